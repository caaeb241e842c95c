// wk_btbpf_pfq_formal_bind: binds the SymbiYosys harness into the proved wk_btbpf_pfq (formal
// only).

bind wk_btbpf_pfq wk_btbpf_pfq_formal #(
    .PFQ_ENTRIES(PFQ_ENTRIES),
    .CHAIN_W    (CHAIN_W),
    .NCAND      (NCAND)
) u_wk_btbpf_pfq_formal (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .cand_pc_i   (cand_pc_i),
    .cand_ctag_i (cand_ctag_i),
    .cand_chain_i(cand_chain_i),
    .head_valid_o(head_valid_o),
    .head_pc_o   (head_pc_o),
    .head_ctag_o (head_ctag_o),
    .head_chain_o(head_chain_o),
    .cand_write_o(cand_write_o),
    .count_q     (count_q),
    .n_write     (n_write),
    .do_pop      (do_pop),
    .rd_ptr_q    (rd_ptr_q),
    .wr_ptr_q    (wr_ptr_q),
    .entry_valid (entry_valid),
    .pos         (pos),
    .pc_q        (pc_q),
    .ctag_q      (ctag_q),
    .chain_q     (chain_q)
);
