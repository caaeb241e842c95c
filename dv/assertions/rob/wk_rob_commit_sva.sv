// wk_rob_commit_sva: checker for the commit selection and head state machine of wk_rob.
// In-order commit: the committed slots are contiguous from the head; no op is committed that
// is not live and complete, or that is the event register's op; a head action commits alone.
// One flush at a time: a flush lasts one cycle, never has a commit output with it, and its kind
// matches what caused it. The head-valid flag to the LSU is low outside RUN; the D-cache clean
// request is held until done; no interrupt or halt request is taken before an FU_LSU head op
// that the LSU has been given, and a head held from the LSU in RUN is the cycle of such an
// entry. Bound into wk_rob.
module wk_rob_commit_sva
  import wk_pkg::*;
  import wk_rob_pkg::*;
#(
    parameter int unsigned RETIRE_W = wk_cfg_pkg::COMMIT_W,
    localparam int unsigned CntW = $clog2(RETIRE_W + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic            [         2:0] state_q,
    input wk_rob_kind_e                   hd_kind_q,
    input logic            [RETIRE_W-1:0] commit_vec,
    input logic                           irq_take,
    input logic                           dbg_take,
    input wk_rob_slot_t    [RETIRE_W-1:0] slot_i,
    input logic                           ev_valid_i,
    input wk_rob_ptr_t                    ev_ptr_i,
    input logic                           csr_trap_valid_o,
    input logic            [         2:0] hd_tk_q,                  // what TRAP does
    input wk_rob_csr_cmt_t                csr_cmt_o,
    input wk_commit_t      [RETIRE_W-1:0] rob_ren_commit_o,
    input logic                           rob_ftq_commit_valid_o,
    input logic            [    CntW-1:0] rob_lsu_commit_loads_o,
    input logic            [    CntW-1:0] rob_lsu_commit_stores_o,
    input logic                           rob_lsu_head_valid_o,
    input logic                           rob_lsu_dclean_req_o,
    input logic                           lsu_rob_dclean_done_i,
    input logic                           rob_flush_valid_o,
    input wk_flush_kind_e                 rob_flush_kind_o
);

  // State encoding of wk_rob_commit.
  localparam logic [2:0] StRun = 3'd0;
  localparam logic [2:0] StTrap = 3'd2;
  localparam logic [2:0] StPre = 3'd3;
  localparam logic [2:0] StFlush = 3'd4;
  // TRAP kinds of wk_rob_commit: the trap request, the replay, the rest redirect to the debug
  // ROM without a request.
  localparam logic [2:0] TkTrap = 3'd0;
  localparam logic [2:0] TkReplay = 3'd1;

  logic dbg_redirect;
  assign dbg_redirect = (state_q == StTrap) && (hd_tk_q != TkTrap) && (hd_tk_q != TkReplay);

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off);

  int unsigned n_commit;
  int unsigned n_commit_out;

  always_comb begin
    n_commit     = 0;
    n_commit_out = 0;
    for (int unsigned k = 0; k < RETIRE_W; k++) begin
      n_commit += 32'(commit_vec[k]);
      n_commit_out += 32'(rob_ren_commit_o[k].valid);
    end
  end

  a_state_legal :
  assert property (state_q <= StFlush);

  // ---------------------------------------------------------------------------------------
  // In-order commit of complete ops only
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < RETIRE_W; k++) begin : g_slot
    if (k > 0) begin : g_contig
      a_commit_contiguous :
      assert property (commit_vec[k] |-> commit_vec[k-1]);

      a_out_contiguous :
      assert property (rob_ren_commit_o[k].valid |-> rob_ren_commit_o[k-1].valid);
    end

    a_commit_complete :
    assert property (commit_vec[k] |-> slot_i[k].valid && slot_i[k].complete);

    a_commit_not_flagged :
    assert property (commit_vec[k] |-> !(ev_valid_i && (ev_ptr_i == slot_i[k].ptr)));

    if (k == 0) begin : g_head
      a_head_action_alone :
      assert property (commit_vec[0] && (slot_i[0].cmt.kind != RK_NONE) |-> n_commit == 1);
    end else begin : g_behind
      a_no_head_action_behind :
      assert property (commit_vec[k] |-> slot_i[k].cmt.kind == RK_NONE);
    end
  end

  a_commit_registered :
  assert property (1'b1 |=> n_commit_out == $past(n_commit));

  a_retired_count :
  assert property (1'b1 |=> 32'(csr_cmt_o.retired) == $past(n_commit));

  a_commit_only_in_run_or_wait :
  assert property (n_commit != 0 |-> (state_q == StRun) || (state_q == 3'd1));

  // ---------------------------------------------------------------------------------------
  // One flush at a time
  // ---------------------------------------------------------------------------------------
  a_flush_one_cycle :
  assert property (rob_flush_valid_o |=> !rob_flush_valid_o);

  a_flush_state :
  assert property (rob_flush_valid_o == (state_q == StFlush));

  a_flush_no_commit :
  assert property (rob_flush_valid_o |-> (n_commit_out == 0) && !rob_ftq_commit_valid_o
                   && (rob_lsu_commit_loads_o == '0) && (rob_lsu_commit_stores_o == '0)
                   && (csr_cmt_o == '0));

  a_flush_trap_kind :
  assert property (rob_flush_valid_o && (rob_flush_kind_o == FLUSH_TRAP) |-> $past(
      csr_trap_valid_o || dbg_redirect
  ));

  a_flush_replay_kind :
  assert property (rob_flush_valid_o && (rob_flush_kind_o == FLUSH_REPLAY) |-> $past(
      state_q == StTrap
  ) && !$past(
      csr_trap_valid_o
  ) && (n_commit_out == 0));

  a_flush_xret_kind :
  assert property (rob_flush_valid_o && (rob_flush_kind_o == FLUSH_XRET) |-> $past(
      state_q == StPre
  ) && (hd_kind_q inside {RK_MRET, RK_SRET, RK_DRET}));

  a_flush_fence_i_kind :
  assert property (rob_flush_valid_o && (rob_flush_kind_o == FLUSH_FENCE_I) |-> $past(
      state_q == StPre
  ) && (hd_kind_q == RK_FENCE_I));

  a_flush_refetch_kind :
  assert property (rob_flush_valid_o && (rob_flush_kind_o == FLUSH_REFETCH) |-> $past(
      state_q == StPre
  ) && (hd_kind_q inside {RK_CSR, RK_SFENCE}));

  // A trap request stands alone: nothing commits in its cycle.
  a_trap_alone :
  assert property (csr_trap_valid_o |-> (n_commit == 0));

  // ---------------------------------------------------------------------------------------
  // LSU and interrupts
  // ---------------------------------------------------------------------------------------
  a_head_valid_in_run :
  assert property (rob_lsu_head_valid_o |-> state_q == StRun);

  a_dclean_held :
  assert property (rob_lsu_dclean_req_o && !lsu_rob_dclean_done_i |=> rob_lsu_dclean_req_o);

  a_dclean_done_requested :
  assert property (lsu_rob_dclean_done_i |-> rob_lsu_dclean_req_o);

  // The LSU has been given the head op: rob_lsu_head_valid_o was high with an FU_LSU op at
  // the head since the head last moved (a commit of slot 0). A replay's flush refetches the
  // same op as the head, so only the other flushes forget it.
  logic lsu_given;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsu_given <= 1'b0;
    end else if (commit_vec[0] || (rob_flush_valid_o && (rob_flush_kind_o != FLUSH_REPLAY))) begin
      lsu_given <= 1'b0;
    end else if (rob_lsu_head_valid_o && slot_i[0].valid && slot_i[0].cmt.lsu) begin
      lsu_given <= 1'b1;
    end
  end

  a_no_irq_before_given_lsu_op :
  assert property (irq_take |-> !(slot_i[0].cmt.lsu && lsu_given) && (n_commit == 0));

  a_no_dbg_entry_before_given_lsu_op :
  assert property (dbg_take |-> !(slot_i[0].cmt.lsu && lsu_given));

  // A head withheld from the LSU in RUN is never left waiting: the entry is taken at once.
  a_head_hold_takes :
  assert property ((state_q == StRun) && slot_i[0].valid && !rob_lsu_head_valid_o
                   |-> irq_take || dbg_take);

endmodule
