// Binds the issue-unit checkers: one into every wk_issue_queue, one into wk_isu.
bind wk_issue_queue wk_issue_queue_sva #(
    .ENTRIES(ENTRIES),
    .PORTS  (PORTS),
    .DIS_W  (DIS_W),
    .HAS_STD(HAS_STD)
) u_wk_issue_queue_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .dis_valid_i(dis_valid_i),
    .slot_entry (slot_entry),
    .valid_q    (valid_q),
    .main_pend_q(main_pend_q),
    .main_spec_q(main_spec_q),
    .std_pend_q (std_pend_q),
    .std_spec_q (std_spec_q),
    .split_q    (split_q),
    .req        (req),
    .gnt        (gnt),
    .free_q     (free_q),
    .empty_q    (empty_q),
    .iss_valid_o(iss_valid_o),
    .iss_uop_o  (iss_uop_o),
    .std_valid_o(std_valid_o),
    .std_uop_o  (std_uop_o),
    .br_update_i(br_update_i),
    .flush_i    (flush_i)
);

bind wk_isu wk_isu_sva #(
    .DIS_W(DIS_W)
) u_wk_isu_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .dis_isu_valid_i     (dis_isu_valid_i),
    .dis_isu_uop_i       (dis_isu_uop_i),
    .exu_br_update_i     (exu_br_update_i),
    .rob_flush_i         (rob_flush_i),
    .isu_exu_req_o       (isu_exu_req_o),
    .isu_lsu_req_o       (isu_lsu_req_o),
    .isu_lsu_std_o       (isu_lsu_std_o),
    .isu_fpu_req_o       (isu_fpu_req_o),
    .alu1_wake           (alu1_wake),
    .mul_wake_q          (mul_wake_q),
    .exu_isu_div_wakeup_i(exu_isu_div_wakeup_i),
    .exu_isu_div_req_i   (exu_isu_div_req_i),
    .isu_exu_div_gnt_o   (isu_exu_div_gnt_o),
    .lsu_isu_load_spec_i (lsu_isu_load_spec_i),
    .ld_m3_valid         (ld_m3_valid),
    .ld_m3_tag           (ld_m3_tag),
    .wb                  (wb),
    .std_rr_valid        (std_rr_valid),
    .mem_rr_sfence       (mem_rr_sfence)
);
