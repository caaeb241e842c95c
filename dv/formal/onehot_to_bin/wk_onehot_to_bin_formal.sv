// wk_onehot_to_bin_formal: SymbiYosys harness of wk_onehot_to_bin, bound into the proved
// instance. Combinational: the input is assumed one-hot or zero (the caller's obligation, which
// wk_onehot_to_bin_sva asserts as a_input_onehot), and f_bin_spec, the equivalence with the
// specification (the index of the set bit, 0 for zero), is asserted; its twin of the same name
// after the prefix (a_) is in wk_onehot_to_bin_sva, which the Verilator unit test runs.
module wk_onehot_to_bin_formal #(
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
    f_input_onehot : assume ((onehot_i & (onehot_i - 1'b1)) == '0);
    f_bin_spec : assert (bin_o == set_idx(onehot_i));
  end

endmodule
