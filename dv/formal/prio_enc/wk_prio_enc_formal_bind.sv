// wk_prio_enc_formal_bind: binds the SymbiYosys harness into the proved wk_prio_enc (formal
// only).

bind wk_prio_enc wk_prio_enc_formal #(
    .N(N)
) u_wk_prio_enc_formal (
    .req_i  (req_i),
    .idx_o  (idx_o),
    .valid_o(valid_o)
);
