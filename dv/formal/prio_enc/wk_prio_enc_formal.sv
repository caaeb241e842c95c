// wk_prio_enc_formal: SymbiYosys harness of wk_prio_enc, bound into the proved instance.
// Combinational: immediate assertions over any req_i; each has a twin of the same name after its
// f_ prefix (a_) in wk_prio_enc_sva, which the Verilator unit test runs. f_idx_spec is the
// equivalence with the specification: the index of the lowest set bit, 0 when none is set.
module wk_prio_enc_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic [       N-1:0] req_i,
    input logic [IdxWidth-1:0] idx_o,
    input logic                valid_o
);

  // Index of the lowest set bit, 0 when none is set.
  function automatic logic [IdxWidth-1:0] lowest_idx(logic [N-1:0] req);
    logic [IdxWidth-1:0] idx;
    idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) idx = IdxWidth'(i);
    end
    return idx;
  endfunction

  always_comb begin
    f_valid : assert (valid_o == (req_i != '0));
    f_idx_spec : assert (idx_o == lowest_idx(req_i));
  end

endmodule
