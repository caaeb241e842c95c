// wk_arb_rr_formal_bind: binds the SymbiYosys harness into the proved wk_arb_rr (formal only).

bind wk_arb_rr wk_arb_rr_formal #(
    .N(N)
) u_wk_arb_rr_formal (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .accept_i(accept_i),
    .gnt_o   (gnt_o),
    .mask_q  (mask_q)
);
