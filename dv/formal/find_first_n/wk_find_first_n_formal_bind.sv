// wk_find_first_n_formal_bind: binds the SymbiYosys harness into the proved wk_find_first_n
// (formal only).

bind wk_find_first_n wk_find_first_n_formal #(
    .N(N),
    .K(K)
) u_wk_find_first_n_formal (
    .req_i  (req_i),
    .gnt_o  (gnt_o),
    .valid_o(valid_o)
);
