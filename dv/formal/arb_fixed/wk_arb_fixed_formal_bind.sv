// wk_arb_fixed_formal_bind: binds the SymbiYosys harness into the proved wk_arb_fixed (formal
// only).

bind wk_arb_fixed wk_arb_fixed_formal #(
    .N(N)
) u_wk_arb_fixed_formal (
    .req_i(req_i),
    .gnt_o(gnt_o)
);
