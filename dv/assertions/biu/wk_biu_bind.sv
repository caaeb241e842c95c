// Binds the bus-interface checker into every wk_biu.
bind wk_biu wk_biu_sva u_wk_biu_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .biu_axi_ar_valid_o(biu_axi_ar_valid_o),
    .axi_biu_ar_ready_i(axi_biu_ar_ready_i),
    .biu_axi_ar_o      (biu_axi_ar_o),
    .biu_axi_aw_valid_o(biu_axi_aw_valid_o),
    .axi_biu_aw_ready_i(axi_biu_aw_ready_i),
    .biu_axi_aw_o      (biu_axi_aw_o),
    .biu_axi_w_valid_o (biu_axi_w_valid_o),
    .axi_biu_w_ready_i (axi_biu_w_ready_i),
    .biu_axi_w_o       (biu_axi_w_o),
    .axi_biu_r_valid_i (axi_biu_r_valid_i),
    .axi_biu_r_i       (axi_biu_r_i),
    .axi_biu_b_valid_i (axi_biu_b_valid_i),
    .axi_biu_b_i       (axi_biu_b_i)
);
