// wk_rename_sva: checker for wk_rename, bound to every instance.
// Group handshake rules on both sides of the R1 output register; checkpoint invariants; and a
// shadow of each free list: a bit per physical register that is set when the register is free,
// cleared when rename allocates it and set again when commit frees it or recovery returns it.
// Recovery uses shadow in-flight vectors (allocated, not committed) and, per checkpoint, the
// registers allocated after it was taken. Checks: no register allocated while allocated, none
// freed while free, integer register 0 never allocated or freed, and each shadow population
// equals the free list's count in every cycle.
module wk_rename_sva
  import wk_pkg::*;
#(
    parameter int unsigned DECODE_W       = wk_cfg_pkg::DECODE_W,
    parameter int unsigned COMMIT_W       = wk_cfg_pkg::COMMIT_W,
    parameter int unsigned INT_PREGS      = wk_cfg_pkg::INT_PREGS,
    parameter int unsigned FP_PREGS       = wk_cfg_pkg::FP_PREGS,
    parameter int unsigned BR_CHECKPOINTS = wk_cfg_pkg::BR_CHECKPOINTS
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic          [              DECODE_W-1:0] dec_ren_valid_i,
    input wk_uop_t       [              DECODE_W-1:0] dec_ren_uop_i,
    input logic                                       ren_dec_ready_o,
    input logic          [              DECODE_W-1:0] ren_dis_valid_o,
    input wk_uop_t       [              DECODE_W-1:0] ren_dis_uop_o,
    input logic                                       dis_ren_ready_i,
    input wk_br_update_t                              exu_br_update_i,
    input wk_flush_t                                  rob_flush_i,
    input wk_commit_t    [              COMMIT_W-1:0] rob_ren_commit_i,
    // Internal signals
    input logic                                       fire_r1,
    input wk_uop_t       [              DECODE_W-1:0] uop_r1,
    input logic          [        BR_CHECKPOINTS-1:0] ckpt_held,
    input logic          [$clog2(INT_PREGS-32+1)-1:0] int_free_count,
    input logic          [ $clog2(FP_PREGS-32+1)-1:0] fp_free_count
);

  localparam int unsigned MaxPregs = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;

  logic kill;
  logic flush;
  logic mispredict;
  logic resolve;
  assign flush = rob_flush_i.valid;
  assign kill = flush || (exu_br_update_i.valid && exu_br_update_i.mispredict);
  assign mispredict = !flush && exu_br_update_i.valid && exu_br_update_i.mispredict;
  assign resolve = !flush && exu_br_update_i.valid;

  // ==========================================================================================
  // Handshake rules
  // ==========================================================================================
  for (genvar k = 1; k < DECODE_W; k++) begin : g_contig
    a_dec_valid_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dec_ren_valid_i[k] |-> dec_ren_valid_i[k-1]);
    a_out_valid_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ren_dis_valid_o[k] |-> ren_dis_valid_o[k-1]);
  end

  a_no_ready_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |-> !ren_dec_ready_o);

  a_no_accept_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ren_dis_valid_o[0] && !dis_ren_ready_i |-> !ren_dec_ready_o);

  wk_br_mask_t resolve_oh;
  always_comb begin
    resolve_oh = '0;
    if (exu_br_update_i.valid) resolve_oh[exu_br_update_i.br_tag] = 1'b1;
  end

  // Values of the previous cycle, in explicit registers (the rules below compare a cycle with
  // the one before it).
  logic dec_wait_q;  // a group was offered, not taken and not killed
  logic fire_q;
  logic kill_q;
  logic out_wait_q;  // the output register held a group that dispatch did not take
  logic [DECODE_W-1:0] dec_valid_prev;
  wk_uop_t [DECODE_W-1:0] dec_uop_prev;
  logic [DECODE_W-1:0] out_valid_prev;
  wk_uop_t [DECODE_W-1:0] out_uop_prev;
  wk_br_mask_t resolve_prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_wait_q <= 1'b0;
      fire_q     <= 1'b0;
      kill_q     <= 1'b0;
      out_wait_q <= 1'b0;
    end else begin
      dec_wait_q <= dec_ren_valid_i[0] && !ren_dec_ready_o && !kill;
      fire_q     <= fire_r1;
      kill_q     <= kill;
      out_wait_q <= ren_dis_valid_o[0] && !dis_ren_ready_i && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_valid_prev <= dec_ren_valid_i;
    dec_uop_prev   <= dec_ren_uop_i;
    out_valid_prev <= ren_dis_valid_o;
    out_uop_prev   <= ren_dis_uop_o;
    resolve_prev   <= resolve_oh;
  end

  // A held group keeps its valids and payload; only resolved bits leave the masks.
  logic out_same;
  always_comb begin
    out_same = (ren_dis_valid_o == out_valid_prev);
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      automatic wk_uop_t expect_uop = out_uop_prev[k];
      expect_uop.br_mask = out_uop_prev[k].br_mask & ~resolve_prev;
      if (ren_dis_uop_o[k] != expect_uop) out_same = 1'b0;
    end
  end

  // The decoder holds a group it offers until rename takes it, unless a kill drops it.
  a_dec_group_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_wait_q |-> dec_ren_valid_i == dec_valid_prev &&
                                  dec_ren_uop_i == dec_uop_prev);

  a_out_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fire_q |-> ren_dis_valid_o == dec_valid_prev);

  a_out_cleared_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_q |-> ren_dis_valid_o == '0);

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_wait_q |-> out_same);

  // ==========================================================================================
  // Checkpoint invariants (a shadow of the held set, with the order in which they were taken)
  // ==========================================================================================
  logic [BR_CHECKPOINTS-1:0] held_sh;
  logic [BR_CHECKPOINTS-1:0] held_sh_d;
  int unsigned taken_seq[BR_CHECKPOINTS];  // order of taking, for "younger than"
  int unsigned seq_q;
  logic err_tag_busy;  // a tag taken that was held
  logic err_tag_dup;  // two slots of a group took one tag

  always_comb begin
    held_sh_d    = held_sh;
    err_tag_busy = 1'b0;
    err_tag_dup  = 1'b0;
    if (resolve) held_sh_d[exu_br_update_i.br_tag] = 1'b0;
    if (mispredict) begin
      for (int unsigned t = 0; t < BR_CHECKPOINTS; t++) begin
        if (held_sh[t] && (taken_seq[t] > taken_seq[exu_br_update_i.br_tag])) held_sh_d[t] = 1'b0;
      end
    end
    if (fire_r1) begin
      for (int unsigned k = 0; k < DECODE_W; k++) begin
        if (dec_ren_valid_i[k] && uop_r1[k].br_alloc) begin
          if (held_sh[uop_r1[k].br_tag]) err_tag_busy = 1'b1;
          if (held_sh_d[uop_r1[k].br_tag] && !held_sh[uop_r1[k].br_tag]) err_tag_dup = 1'b1;
          held_sh_d[uop_r1[k].br_tag] = 1'b1;
        end
      end
    end
    if (flush) held_sh_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_sh <= '0;
      seq_q   <= 0;
      for (int unsigned t = 0; t < BR_CHECKPOINTS; t++) taken_seq[t] <= 0;
    end else begin
      held_sh <= held_sh_d;
      if (fire_r1) begin
        for (int unsigned k = 0; k < DECODE_W; k++) begin
          if (dec_ren_valid_i[k] && uop_r1[k].br_alloc) taken_seq[uop_r1[k].br_tag] <= seq_q + k;
        end
        seq_q <= seq_q + DECODE_W;
      end
    end
  end

  a_tag_was_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_tag_busy && !err_tag_dup);

  a_held_matches_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_held == held_sh);

  a_resolve_is_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resolve |-> held_sh[exu_br_update_i.br_tag]);

  logic flush_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_q <= 1'b0;
    else flush_q <= flush;
  end

  a_none_held_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |-> ckpt_held == '0);

  for (genvar k = 0; k < DECODE_W; k++) begin : g_mask
    a_mask_subset_of_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ren_dis_valid_o[k] |-> (ren_dis_uop_o[k].br_mask & ~ckpt_held) == '0);
    // Checked when the group is loaded: once its branch is dispatched (the rest of the group
    // may still wait), the branch can resolve and release its checkpoint.
    a_own_tag_not_in_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fire_q && ren_dis_valid_o[k] && ren_dis_uop_o[k].br_alloc
                     |-> !ren_dis_uop_o[k].br_mask[ren_dis_uop_o[k].br_tag] &&
                         ckpt_held[ren_dis_uop_o[k].br_tag]);
    a_no_x0_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ren_dis_valid_o[k] && ren_dis_uop_o[k].rd_we && !ren_dis_uop_o[k].rd_fp
                     |-> ren_dis_uop_o[k].ldst != 5'd0 && ren_dis_uop_o[k].pdst != '0);
  end

  // ==========================================================================================
  // Free-list shadows
  // ==========================================================================================
  // Index 0: integer file, 1: FP file.
  logic [1:0][MaxPregs-1:0] free_sh;
  logic [1:0][MaxPregs-1:0] inflight_sh;
  logic [BR_CHECKPOINTS-1:0][1:0][MaxPregs-1:0] since_sh;  // allocated after checkpoint t
  logic [1:0][MaxPregs-1:0] free_sh_d;
  logic [1:0][MaxPregs-1:0] inflight_sh_d;
  logic [BR_CHECKPOINTS-1:0][1:0][MaxPregs-1:0] since_sh_d;
  logic err_alloc_busy;  // allocated a register that was not free
  logic err_alloc_zero;  // allocated integer register 0
  logic err_free_free;  // freed a register that was free
  logic err_free_zero;  // freed integer register 0
  logic err_commit_unknown;  // committed a register that was not in flight
  logic [BR_CHECKPOINTS-1:0] taken_grp;  // checkpoints taken by older slots of the group

  always_comb begin
    free_sh_d = free_sh;
    inflight_sh_d = inflight_sh;
    since_sh_d = since_sh;
    err_alloc_busy = 1'b0;
    err_alloc_zero = 1'b0;
    err_free_free = 1'b0;
    err_free_zero = 1'b0;
    err_commit_unknown = 1'b0;
    taken_grp = '0;
    // Commit first: its registers are older than anything renamed or recovered in this cycle.
    for (int unsigned c = 0; c < COMMIT_W; c++) begin
      if (rob_ren_commit_i[c].valid && rob_ren_commit_i[c].rd_we &&
          (rob_ren_commit_i[c].rd_fp || rob_ren_commit_i[c].ldst != 5'd0)) begin
        automatic int unsigned f = rob_ren_commit_i[c].rd_fp ? 1 : 0;
        automatic wk_preg_t o = rob_ren_commit_i[c].old_pdst;
        automatic wk_preg_t p = rob_ren_commit_i[c].pdst;
        if (free_sh_d[f][o]) err_free_free = 1'b1;
        if (f == 0 && o == 0) err_free_zero = 1'b1;
        if (!inflight_sh_d[f][p]) err_commit_unknown = 1'b1;
        free_sh_d[f][o] = 1'b1;
        inflight_sh_d[f][p] = 1'b0;
      end
    end
    if (flush) begin
      for (int unsigned f = 0; f < 2; f++) begin
        free_sh_d[f] = free_sh_d[f] | inflight_sh_d[f];
        inflight_sh_d[f] = '0;
      end
    end else if (mispredict) begin
      for (int unsigned f = 0; f < 2; f++) begin
        automatic logic [MaxPregs-1:0] back = since_sh[exu_br_update_i.br_tag][f];
        free_sh_d[f] = free_sh_d[f] | back;
        inflight_sh_d[f] = inflight_sh_d[f] & ~back;
        for (int unsigned t = 0; t < BR_CHECKPOINTS; t++) since_sh_d[t][f] &= ~back;
      end
    end else if (fire_r1) begin
      taken_grp = '0;
      for (int unsigned k = 0; k < DECODE_W; k++) begin
        if (dec_ren_valid_i[k] && uop_r1[k].rd_we) begin
          automatic int unsigned f = uop_r1[k].rd_fp ? 1 : 0;
          automatic wk_preg_t p = uop_r1[k].pdst;
          if (!free_sh_d[f][p]) err_alloc_busy = 1'b1;
          if (f == 0 && p == 0) err_alloc_zero = 1'b1;
          free_sh_d[f][p] = 1'b0;
          inflight_sh_d[f][p] = 1'b1;
          // Every checkpoint held before this op, and those taken by older slots, see it;
          // its own checkpoint is taken after its destination is renamed.
          for (int unsigned t = 0; t < BR_CHECKPOINTS; t++) begin
            if (held_sh[t] || taken_grp[t]) since_sh_d[t][f][p] = 1'b1;
          end
        end
        if (dec_ren_valid_i[k] && uop_r1[k].br_alloc) begin
          since_sh_d[uop_r1[k].br_tag] = '0;
          taken_grp[uop_r1[k].br_tag]  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < MaxPregs; r++) begin
        free_sh[0][r] <= (r >= 32) && (r < INT_PREGS);
        free_sh[1][r] <= (r >= 32) && (r < FP_PREGS);
      end
      inflight_sh <= '0;
      since_sh <= '0;
    end else begin
      free_sh <= free_sh_d;
      inflight_sh <= inflight_sh_d;
      since_sh <= since_sh_d;
    end
  end

  a_alloc_was_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_alloc_busy && !err_alloc_zero);

  a_free_was_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !err_free_free && !err_free_zero && !err_commit_unknown);

  a_int_count_matches_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      free_sh[0]
  ) == int'(int_free_count));

  a_fp_count_matches_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      free_sh[1]
  ) == int'(fp_free_count));

  logic unused_inputs;
  assign unused_inputs = ^{exu_br_update_i, rob_flush_i};

endmodule
