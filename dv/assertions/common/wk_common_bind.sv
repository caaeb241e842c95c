// wk_common_bind: binds each common-cell checker into every instance of its cell. The bind
// statements stand at file level, so compiling this file with the design is enough.

bind wk_ram_1p wk_ram_1p_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wk_ram_1p_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .rdata_o(rdata_o)
);

bind wk_ram_1r1w wk_ram_1r1w_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wk_ram_1r1w_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .rdata_o(rdata_o)
);

bind wk_clock_gate wk_clock_gate_sva u_wk_clock_gate_sva (
    .clk_i    (clk_i),
    .en_i     (en_i),
    .test_en_i(test_en_i),
    .clk_o    (clk_o)
);

bind wk_sync wk_sync_sva #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_wk_sync_sva (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_i),
    .q_o   (q_o)
);

bind wk_rst_sync wk_rst_sync_sva u_wk_rst_sync_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_no),
    .sync_q     (sync_q)
);

bind wk_cdc_fifo wk_cdc_fifo_sva #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .RST_HANDSHAKE(RST_HANDSHAKE)
) u_wk_cdc_fifo_sva (
    .wr_clk_i     (wr_clk_i),
    .wr_rst_ni    (wr_rst_ni),
    .wr_valid_i   (wr_valid_i),
    .wr_data_i    (wr_data_i),
    .wr_side_rst_n(wr_side_rst_n),
    .wr_ready_o   (wr_ready_o),
    .wr_ptr_q     (wr_ptr_q),
    .wr_gray_q    (wr_gray_q),
    .wr_rd_gray   (wr_rd_gray),
    .rd_clk_i     (rd_clk_i),
    .rd_rst_ni    (rd_rst_ni),
    .rd_side_rst_n(rd_side_rst_n),
    .rd_valid_o   (rd_valid_o),
    .rd_ready_i   (rd_ready_i),
    .rd_data_o    (rd_data_o),
    .rd_ptr_q     (rd_ptr_q),
    .rd_gray_q    (rd_gray_q),
    .rd_wr_gray   (rd_wr_gray),
    .mem_q        (mem_q),
    .wr_hold      (wr_hold),
    .rd_hold      (rd_hold),
    .wr_sync_q    (u_rd_ptr_sync.sync_q[1:0]),
    .rd_sync_q    (u_wr_ptr_sync.sync_q[1:0])
);

bind wk_fifo wk_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wk_fifo_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o),
    .empty_o    (empty_o),
    .full_o     (full_o),
    .wr_ptr_q   (wr_ptr_q),
    .rd_ptr_q   (rd_ptr_q),
    .mem_q      (mem_q)
);

bind wk_arb_rr wk_arb_rr_sva #(
    .N(N)
) u_wk_arb_rr_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .accept_i(accept_i),
    .gnt_o   (gnt_o),
    .mask_q  (mask_q)
);

bind wk_arb_fixed wk_arb_fixed_sva #(
    .N(N)
) u_wk_arb_fixed_sva (
    .req_i(req_i),
    .gnt_o(gnt_o)
);

bind wk_onehot_to_bin wk_onehot_to_bin_sva #(
    .N(N)
) u_wk_onehot_to_bin_sva (
    .onehot_i(onehot_i),
    .bin_o   (bin_o)
);

bind wk_prio_enc wk_prio_enc_sva #(
    .N(N)
) u_wk_prio_enc_sva (
    .req_i  (req_i),
    .idx_o  (idx_o),
    .valid_o(valid_o)
);

bind wk_find_first_n wk_find_first_n_sva #(
    .N(N),
    .K(K)
) u_wk_find_first_n_sva (
    .req_i  (req_i),
    .gnt_o  (gnt_o),
    .valid_o(valid_o)
);

bind wk_rst_gen wk_rst_gen_sva u_wk_rst_gen_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rcv_rst_ni  (rcv_rst_ni),
    .clr_i       (clr_i),
    .test_mode_i (test_mode_i),
    .rst_no      (rst_no),
    .rst_state_no(rst_state_no)
);
