// wk_arb_fixed_sva: checker for wk_arb_fixed, bound to every instance (combinational cell:
// deferred immediate assertions). The grant is one-hot or zero, is the lowest request, and is
// present whenever a request is; a_gnt_spec states it as the specification's expression (req_i
// AND its two's complement). These are the twins of the SymbiYosys harness's properties
// (dv/formal/arb_fixed, same names after the prefix): the cell has no clock, so the twins are
// deferred immediate assertions.
module wk_arb_fixed_sva #(
    parameter int unsigned N = 4
) (
    input logic [N-1:0] req_i,
    input logic [N-1:0] gnt_o
);

  always_comb begin
    a_gnt_onehot : assert final ($onehot0(gnt_o));
    a_gnt_when_req : assert final ((req_i != '0) == (gnt_o != '0));
    // The grant is a request and no request is below it: gnt_o is the lowest set bit of req_i.
    a_gnt_lowest : assert final ((gnt_o & req_i) == gnt_o && (req_i & (gnt_o - 1'b1)) == '0);
    a_gnt_spec : assert final (gnt_o == (req_i & (~req_i + 1'b1)));
  end

endmodule
