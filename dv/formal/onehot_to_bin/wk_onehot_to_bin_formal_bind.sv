// wk_onehot_to_bin_formal_bind: binds the SymbiYosys harness into the proved wk_onehot_to_bin
// (formal only).

bind wk_onehot_to_bin wk_onehot_to_bin_formal #(
    .N(N)
) u_wk_onehot_to_bin_formal (
    .onehot_i(onehot_i),
    .bin_o   (bin_o)
);
