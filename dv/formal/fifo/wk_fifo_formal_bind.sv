// wk_fifo_formal_bind: binds the SymbiYosys harness into the proved wk_fifo (formal only).

bind wk_fifo wk_fifo_formal #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wk_fifo_formal (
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
