// wk_arb_fixed_formal: SymbiYosys harness of wk_arb_fixed, bound into the proved instance.
// Combinational: immediate assertions over any req_i; each has a twin of the same name after its
// f_ prefix (a_) in wk_arb_fixed_sva, which the Verilator unit test runs. f_gnt_spec is the
// equivalence with the specification's expression: the lowest set bit of req_i (req_i AND its
// two's complement).
module wk_arb_fixed_formal #(
    parameter int unsigned N = 4
) (
    input logic [N-1:0] req_i,
    input logic [N-1:0] gnt_o
);

  always_comb begin
    f_gnt_onehot : assert ((gnt_o & (gnt_o - 1'b1)) == '0);
    f_gnt_when_req : assert ((req_i != '0) == (gnt_o != '0));
    f_gnt_lowest : assert ((gnt_o & req_i) == gnt_o && (req_i & (gnt_o - 1'b1)) == '0);
    f_gnt_spec : assert (gnt_o == (req_i & (~req_i + 1'b1)));
  end

endmodule
