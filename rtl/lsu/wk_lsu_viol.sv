// wk_lsu_viol: store-address search of the load queue (memory-ordering violations). In the M3
// cycle of a first-pass store (one per cycle: store addresses resolve only in M2 of the single
// AGU pipeline) every LQ entry is compared with the store: allocated, executed, not killed now,
// younger than the store, same double word with overlapping bytes, and not forwarded from a
// store younger than this one. The oldest such entry from the LQ head is the victim; the
// request register presents it to the ROB one cycle later (the store's W) as a one-cycle
// replay request, and trains the load-wait predictor. Every input is a register, so the search
// is a stage of its own from the M3 registers to the request register.
module wk_lsu_viol
  import wk_pkg::*;
  import wk_lsu_pkg::*;
#(
    parameter int unsigned ENTRIES = wk_cfg_pkg::LQ_ENTRIES,
    localparam int unsigned IdxW = LQ_IDX_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Recovery: only the kill fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_br_update_t                 br_i,
    input  wk_flush_t                     flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // The searching store (M3)
    input  logic                          st_valid_i,
    input  logic            [PADDR_W-1:3] st_dw_i,
    input  logic            [        7:0] st_mask_i,
    input  wk_sq_ptr_t                    st_sq_ptr_i,
    // LQ entries (registers)
    input  logic            [   IdxW-1:0] lq_head_idx_i,
    input  wk_lsu_lq_srch_t [ENTRIES-1:0] lq_i,
    // Replay request to the ROB and predictor training (registers)
    output logic                          replay_valid_o,
    output wk_rob_ptr_t                   replay_ptr_o,
    output wk_lwp_idx_t                   train_idx_o,
    // The request's victim and store, for the checker
    output logic            [   IdxW-1:0] victim_idx_o,
    output wk_sq_ptr_t                    store_ptr_o
);

  if (ENTRIES < 2 || ENTRIES != wk_cfg_pkg::LQ_ENTRIES) begin : g_bad_entries
    $error("wk_lsu_viol: ENTRIES must be at least 2 and equal LQ_ENTRIES (wk_lq_ptr_t)");
  end

  wk_br_mask_t br_kill;
  assign br_kill = br_kill_bit(br_i.valid, br_i.mispredict, br_i.br_tag);

  // Per entry: the violation condition. The address and age compares use registers only; the
  // mispredict kill enters the last AND term.
  logic [ENTRIES-1:0] hit;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      hit[e] = st_valid_i && lq_i[e].live && lq_i[e].exec && sq_older(st_sq_ptr_i, lq_i[e].sq_ptr)
          && (lq_i[e].dw == st_dw_i) && ((lq_i[e].mask & st_mask_i) != 8'h00) &&
          !(lq_i[e].fwd && sq_older(st_sq_ptr_i, lq_i[e].fwd_ptr)) &&
          ((lq_i[e].br_mask & br_kill) == '0);
    end
  end

  // Oldest from the head: entries at or above the head index come first.
  function automatic logic [IdxW:0] oldest(logic [ENTRIES-1:0] cand, logic [IdxW-1:0] head);
    logic [IdxW:0] r;  // {found, index}
    r = '0;
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (cand[e-1] && (e - 1) < int'(head)) r = {1'b1, IdxW'(e - 1)};
    end
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (cand[e-1] && (e - 1) >= int'(head)) r = {1'b1, IdxW'(e - 1)};
    end
    return r;
  endfunction

  logic            found;
  logic [IdxW-1:0] victim;

  assign {found, victim} = oldest(hit, lq_head_idx_i);

  // Request register (W)
  logic                   req_valid_q;
  wk_rob_ptr_t            req_rob_ptr_q;
  wk_lwp_idx_t            req_lwp_idx_q;
  logic        [IdxW-1:0] req_victim_q;
  wk_sq_ptr_t             req_store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= found && !flush_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (found) begin
      req_rob_ptr_q <= lq_i[victim].rob_ptr;
      req_lwp_idx_q <= lq_i[victim].lwp_idx;
      req_victim_q  <= victim;
      req_store_q   <= st_sq_ptr_i;
    end
  end

  assign replay_valid_o = req_valid_q;
  assign replay_ptr_o   = req_rob_ptr_q;
  assign train_idx_o    = req_lwp_idx_q;
  assign victim_idx_o   = req_victim_q;
  assign store_ptr_o    = req_store_q;

endmodule
