// wk_onehot_to_bin_sva: checker for wk_onehot_to_bin, bound to every instance (combinational
// cell: deferred immediate assertions). The caller's input must be one-hot or zero, and then
// bin_o is the index of its set bit (0 for zero). a_input_onehot is the SymbiYosys harness's
// assumption and a_bin_spec the twin of its property (dv/formal/onehot_to_bin, same name after
// the prefix).
module wk_onehot_to_bin_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic [       N-1:0] onehot_i,
    input logic [IdxWidth-1:0] bin_o
);

  // Index of the set bit of a one-hot or zero vector.
  function automatic logic [IdxWidth-1:0] set_idx(logic [N-1:0] onehot);
    logic [IdxWidth-1:0] idx;
    idx = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) idx = IdxWidth'(i);
    end
    return idx;
  endfunction

  always_comb begin
    a_input_onehot : assert final ($onehot0(onehot_i));
    a_bin_spec : assert final (!$onehot0(onehot_i) || bin_o == set_idx(onehot_i));
  end

endmodule
