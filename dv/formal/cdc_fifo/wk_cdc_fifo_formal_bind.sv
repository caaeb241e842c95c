// wk_cdc_fifo_formal_bind: binds the SymbiYosys harness into the proved wk_cdc_fifo (formal
// only); the synchronizer stages are read through the hierarchy.

bind wk_cdc_fifo wk_cdc_fifo_formal #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wk_cdc_fifo_formal (
    .test_mode_i  (test_mode_i),
    .wr_clk_i     (wr_clk_i),
    .wr_rst_ni    (wr_rst_ni),
    .wr_valid_i   (wr_valid_i),
    .wr_ready_o   (wr_ready_o),
    .wr_data_i    (wr_data_i),
    .rd_clk_i     (rd_clk_i),
    .rd_rst_ni    (rd_rst_ni),
    .rd_valid_o   (rd_valid_o),
    .rd_ready_i   (rd_ready_i),
    .rd_data_o    (rd_data_o),
    .wr_side_rst_n(wr_side_rst_n),
    .rd_side_rst_n(rd_side_rst_n),
    .wr_ptr_q     (wr_ptr_q),
    .wr_gray_q    (wr_gray_q),
    .rd_ptr_q     (rd_ptr_q),
    .rd_gray_q    (rd_gray_q),
    .mem_q        (mem_q),
    .wr_sync_q    (u_rd_ptr_sync.sync_q),
    .rd_sync_q    (u_wr_ptr_sync.sync_q),
    .wr_rst_sync_q(u_wr_rst_sync.sync_q),
    .rd_rst_sync_q(u_rd_rst_sync.sync_q)
);
