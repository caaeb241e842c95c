// Binds the execution-unit checkers: one into wk_exu, one into every wk_div.
bind wk_exu wk_exu_sva u_wk_exu_sva (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .isu_exu_req_i          (isu_exu_req_i),
    .alu1_valid             (alu1_valid),
    .mul_res                (mul_res),
    .div_res                (div_res),
    .exu_isu_div_busy_o     (exu_isu_div_busy_o),
    .exu_isu_div_req_o      (exu_isu_div_req_o),
    .isu_exu_div_gnt_i      (isu_exu_div_gnt_i),
    .exu_isu_div_wakeup_o   (exu_isu_div_wakeup_o),
    .exu_rob_complete_o     (exu_rob_complete_o),
    .w_mask_q               (w_mask_q),
    .br_update_q            (br_update_q),
    .flush                  (flush),
    .jal_mispredict         (jal_mispredict),
    .isu_exu_bru_rr_valid_i (isu_exu_bru_rr_valid_i),
    .ftq_exu_rd_pred_taken_i(ftq_exu_rd_pred_taken_i),
    .ftq_exu_rd_br_off_i    (ftq_exu_rd_br_off_i)
);

bind wk_div wk_div_sva u_wk_div_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .state_q  (state_q),
    .valid_i  (valid_i),
    .busy_o   (busy_o),
    .wb_req_o (wb_req_o),
    .granted_q(granted_q),
    .gnt2_q   (gnt2_q),
    .count_q  (count_q)
);
