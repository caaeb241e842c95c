// wk_ifu_seq: fetch block queue (FBQ), access sequencer and the F1 and F2 access registers.
// F0: a block taken from the FTQ (valid/ready) enters the FBQ; the sequencer cuts the block
// at the issue pointer into its accesses (first, second, line end; doc/ifu.rst) and loads
// one per cycle into F1. F1: the access reads the I-cache when F2 is empty or moves on (the
// read does not wait for the F2 hit). F2: a hit or fault moves to F3; a miss replays: F1 is
// killed, the sequencer returns to the F2 access and reissues it when the MSHR it waits for
// has finished (with a forced fault after a fill error); an ITLB miss replays it at once, so
// F2 waits for the translation. An FBQ entry is freed when its last access moves to F3.
// Kills: everything (flush, mispredict, resteer) or by age (squash).
module wk_ifu_seq
  import wk_pkg::*;
  import wk_ifu_pkg::*;
#(
    parameter int unsigned ICACHE_MSHRS = wk_cfg_pkg::ICACHE_MSHRS,
    localparam int unsigned IdW = (ICACHE_MSHRS > 1) ? $clog2(ICACHE_MSHRS) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Fetch requests from the FTQ
    input  logic                             req_valid_i,
    input  wk_fetch_req_t                    req_i,
    output logic                             req_ready_o,
    // Control
    input  logic                             halt_i,            // fetch fault outstanding
    input  logic                             hold_accept_i,     // redirect cycle: take nothing
    input  logic                             kill_all_i,        // drop every block
    input  logic                             squash_valid_i,    // drop blocks by age
    input  logic          [     FTQ_IDX_W:0] squash_dist_i,     // ftq_dist of the oldest dropped
    input  wk_ftq_idx_t                      ftq_next_i,        // age reference
    // I-cache F1 read
    output logic                             rd_valid_o,
    output wk_vaddr_t                        rd_vaddr_o,
    output logic          [  LINE_WORDS-1:0] rd_bank_en_o,
    output logic                             f1_want_o,         // F1 reads unless blocked
    input  logic                             rd_block_i,        // install cycle
    // F2 lookup
    input  logic                             f2_fault_i,        // ITLB fault of the F2 access
    input  wk_exc_cause_e                    f2_fault_cause_i,  // its cause
    input  logic                             f2_tlb_miss_i,     // ITLB has no translation yet
    output logic                             f2_lookup_o,
    input  logic                             f2_hit_i,
    input  logic                             f2_wait_any_i,
    input  logic          [         IdW-1:0] f2_wait_id_i,
    input  logic          [ICACHE_MSHRS-1:0] mshr_done_i,
    input  logic          [ICACHE_MSHRS-1:0] mshr_done_err_i,
    output logic                             dmd_reserve_o,     // replay waits for any MSHR
    // F2 to F3
    input  logic                             f3_free_i,         // F3 takes an access now
    output logic                             f3_load_o,
    output wk_ifu_acc_t                      f3_acc_o,
    output wk_fetch_req_t                    f3_blk_o,
    output logic                             f3_fault_o,
    output wk_exc_cause_e                    f3_fault_cause_o,
    output logic                             busy_o
);

  localparam int unsigned PtrW = FBQ_PTR_W + 1;  // with a wrap bit
  typedef logic [PtrW-1:0] ptr_t;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  wk_fetch_req_t [FBQ_DEPTH-1:0] fbq_q;
  ptr_t head_q;  // oldest block with an access not yet in F3
  ptr_t iss_q;  // block of the next access to issue
  ptr_t tail_q;  // next free entry
  wk_ifu_acc_e acc_kind_q;  // next access of the block at iss_q
  logic f1_valid_q;
  wk_ifu_acc_t f1_q;
  logic f2_valid_q;
  wk_ifu_acc_t f2_q;
  logic wait_valid_q;  // a replayed access waits for an MSHR
  logic wait_any_q;  // ... for any MSHR (none was free)
  logic [IdW-1:0] wait_id_q;
  logic resume_fault_q;  // the reissued access gets a forced fault
  logic reserve_q;  // the replayed access found no free MSHR: keep the next one for it

  ptr_t count;
  ptr_t unissued;
  assign count = tail_q - head_q;
  assign unissued = tail_q - iss_q;

  // ---------------------------------------------------------------------------------------
  // FTQ handshake and the block at the issue pointer (bypass when the FBQ has none)
  // ---------------------------------------------------------------------------------------
  logic accept;
  logic have_blk;
  wk_fetch_req_t blk;

  assign req_ready_o = (count < ptr_t'(FBQ_DEPTH)) && !halt_i && !hold_accept_i;
  assign accept = req_valid_i && req_ready_o;
  assign have_blk = (unissued != '0) || accept;
  assign blk = (unissued != '0) ? fbq_q[iss_q[FBQ_PTR_W-1:0]] : req_i;

  // ---------------------------------------------------------------------------------------
  // Access of the block at the issue pointer
  // ---------------------------------------------------------------------------------------
  wk_ifu_acc_t acc_new;
  wk_ifu_acc_e acc_next_kind;
  logic blk_done;  // the access is the block's last
  always_comb begin
    wk_fetch_off_t s;
    wk_fetch_off_t e;
    wk_fetch_off_t span;
    logic pt;
    logic need_second;
    logic next_line;  // parcel E + 1 lies in the next line
    logic line_end;
    logic with_next;  // the last access's window holds parcel E + 1
    s = blk.start_pc[4:1];
    pt = blk.br_valid && blk.pred_taken && (blk.br_off >= s);
    e = pt ? blk.br_off : '1;
    span = e - s;
    need_second = span[3];
    next_line = (e == '1) && blk.start_pc[LINE_OFF_W-1];
    // A block that falls through is followed by the block at the next region, whose first
    // access reads parcel E + 1 (the aligner carries the pending half across): no line-end
    // access. Only a block predicted taken at parcel 15 of the upper region reads it itself.
    line_end = next_line && pt;
    with_next = !next_line;
    acc_new = '0;
    acc_new.kind = acc_kind_q;
    acc_new.fbq_ptr = iss_q[FBQ_PTR_W-1:0];
    acc_new.ftq_idx = blk.ftq_idx;
    acc_new.force_fault = resume_fault_q;
    acc_next_kind = ACC_FIRST;
    case (acc_kind_q)
      ACC_FIRST: begin
        acc_new.addr = blk.start_pc;
        acc_new.n_start = need_second ? wk_ifu_cnt_t'(WIN_STARTS) : wk_ifu_cnt_t'(span) + 1'b1;
        acc_new.reaches_end = !need_second;
        acc_new.last = !need_second && !line_end;
        acc_new.n_valid = acc_new.n_start + wk_ifu_cnt_t'(acc_new.last && with_next);
        acc_next_kind = need_second ? ACC_SECOND : line_end ? ACC_LINE_END : ACC_FIRST;
      end
      ACC_SECOND: begin
        acc_new.addr = {blk.start_pc[VADDR_W-1:5], 1'b1, blk.start_pc[3:0]};
        acc_new.n_start = wk_ifu_cnt_t'(span) - 4'd7;
        acc_new.reaches_end = 1'b1;
        acc_new.last = !line_end;
        acc_new.n_valid = acc_new.n_start + wk_ifu_cnt_t'(acc_new.last && with_next);
        acc_next_kind = line_end ? ACC_LINE_END : ACC_FIRST;
      end
      default: begin  // ACC_LINE_END: parcel 0 of the next line
        acc_new.addr = {blk.start_pc[VADDR_W-1:LINE_OFF_W] + 1'b1, {LINE_OFF_W{1'b0}}};
        acc_new.n_start = '0;
        acc_new.n_valid = 4'd1;
        acc_new.last = 1'b1;
        acc_next_kind = ACC_FIRST;
      end
    endcase
    blk_done = (acc_next_kind == ACC_FIRST);
  end

  // ---------------------------------------------------------------------------------------
  // Squash: which blocks are dropped (the FBQ entries form a queue in age order)
  // ---------------------------------------------------------------------------------------
  logic [FBQ_DEPTH-1:0] fbq_drop;  // by position from head
  ptr_t keep;  // entries kept from head
  logic f1_drop;
  logic f2_drop;

  always_comb begin
    keep = '0;
    for (int j = 0; j < FBQ_DEPTH; j++) begin
      fbq_drop[j] = squash_valid_i &&
          (ftq_dist(ftq_next_i, fbq_q[FBQ_PTR_W'(head_q+ptr_t'(j))].ftq_idx) <= squash_dist_i);
      if ((ptr_t'(j) < count) && !fbq_drop[j]) keep = ptr_t'(j + 1);
    end
  end

  assign f1_drop = squash_valid_i && f1_valid_q && (ftq_dist(
      ftq_next_i, f1_q.ftq_idx
  ) <= squash_dist_i);
  assign f2_drop = squash_valid_i && f2_valid_q && (ftq_dist(
      ftq_next_i, f2_q.ftq_idx
  ) <= squash_dist_i);

  // ---------------------------------------------------------------------------------------
  // F1, F2 and the replay
  // ---------------------------------------------------------------------------------------
  logic f1_want;  // the F1 access can move to F2 (it reads unless an install takes the arrays)
  logic f1_adv;  // the F1 access reads the arrays and moves to F2
  logic f2_fault;
  logic f2_tlb_wait;  // no translation: reissue at once until the ITLB has one
  logic f2_replay;
  logic issue;
  logic wait_done;  // the awaited MSHR finished this cycle (F2 miss cycle or later)
  logic wait_err;
  logic miss_done;
  logic miss_err;

  assign f1_want = f1_valid_q && (!f2_valid_q || f3_free_i);
  assign f1_want_o = f1_want;
  assign f1_adv = f1_want && !rd_block_i;
  // A forced fault needs no translation; without a translation the ITLB fault is not known.
  assign f2_tlb_wait = f2_valid_q && !f2_q.force_fault && f2_tlb_miss_i;
  assign f2_fault = f2_q.force_fault || (f2_fault_i && !f2_tlb_miss_i);
  assign f2_lookup_o = f2_valid_q && !f2_fault && !f2_tlb_miss_i;
  assign f2_replay = (f2_lookup_o && !f2_hit_i) || f2_tlb_wait;
  assign f3_load_o = f2_valid_q && !f2_replay && f3_free_i;
  assign f3_acc_o = f2_q;
  assign f3_blk_o = fbq_q[f2_q.fbq_ptr];
  assign f3_fault_o = f2_fault;
  // A fill error is an access fault; an ITLB fault keeps the ITLB's cause (page or access).
  assign f3_fault_cause_o = f2_q.force_fault ? EXC_INSN_ACCESS : f2_fault_cause_i;

  assign issue = have_blk && !wait_valid_q && !halt_i && !kill_all_i && !squash_valid_i
                 && !f2_replay && (!f1_valid_q || f1_adv);

  assign miss_done = f2_wait_any_i ? (|mshr_done_i) : mshr_done_i[f2_wait_id_i];
  assign miss_err = !f2_wait_any_i && mshr_done_err_i[f2_wait_id_i];
  assign wait_done = wait_any_q ? (|mshr_done_i) : mshr_done_i[wait_id_q];
  assign wait_err = !wait_any_q && mshr_done_err_i[wait_id_q];

  // I-cache read of the F1 access: the banks of its window
  logic unused_hi;
  always_comb begin
    logic [LINE_OFF_W-2:0] lo;
    logic [LINE_OFF_W-2:0] hi;
    lo = f1_q.addr[LINE_OFF_W-1:1];
    hi = lo + (LINE_OFF_W - 1)'(f1_q.n_valid) - 1'b1;
    unused_hi = ^hi[1:0];
    for (int b = 0; b < LINE_WORDS; b++) begin
      rd_bank_en_o[b] = (b >= int'(lo[LINE_OFF_W-2:2])) && (b <= int'(hi[LINE_OFF_W-2:2]));
    end
  end
  assign rd_valid_o = f1_adv;
  assign rd_vaddr_o = f1_q.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else if (kill_all_i) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      if (f2_replay || (squash_valid_i && (f1_drop || f2_drop))) f1_valid_q <= 1'b0;
      else if (issue) f1_valid_q <= 1'b1;
      else if (f1_adv) f1_valid_q <= 1'b0;

      if (f2_replay || (squash_valid_i && f2_drop)) f2_valid_q <= 1'b0;
      else if (f1_adv) f2_valid_q <= !(squash_valid_i && f1_drop);
      else if (f3_load_o) f2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) f1_q <= acc_new;
    if (f1_adv) f2_q <= f1_q;
  end

  // ---------------------------------------------------------------------------------------
  // FBQ pointers, the sequencer position and the wait state
  // ---------------------------------------------------------------------------------------
  logic fbq_retire;
  assign fbq_retire = f3_load_o && f2_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      iss_q <= '0;
      tail_q <= '0;
      acc_kind_q <= ACC_FIRST;
      wait_valid_q <= 1'b0;
      wait_any_q <= 1'b0;
      wait_id_q <= '0;
      resume_fault_q <= 1'b0;
    end else if (kill_all_i) begin
      head_q <= tail_q;
      iss_q <= tail_q;
      acc_kind_q <= ACC_FIRST;
      wait_valid_q <= 1'b0;
      resume_fault_q <= 1'b0;
    end else if (squash_valid_i) begin
      // No access is issued and no block taken in a squash cycle.
      tail_q <= head_q + keep;
      if (fbq_retire && !f2_drop) head_q <= head_q + 1'b1;
      if (f2_replay && !f2_drop) begin
        iss_q <= head_q;
        acc_kind_q <= f2_q.kind;
        wait_valid_q <= !miss_done && !f2_tlb_wait;
        wait_any_q <= f2_wait_any_i;
        wait_id_q <= f2_wait_id_i;
        resume_fault_q <= miss_done && miss_err && !f2_tlb_wait;
      end else begin
        if ((iss_q - head_q) >= keep) begin
          iss_q <= head_q + keep;
          acc_kind_q <= ACC_FIRST;
        end
        if (keep == '0) begin
          wait_valid_q   <= 1'b0;
          resume_fault_q <= 1'b0;
        end else if (wait_valid_q && wait_done) begin
          wait_valid_q   <= 1'b0;
          resume_fault_q <= wait_err;
        end
      end
    end else begin
      if (accept) tail_q <= tail_q + 1'b1;
      if (fbq_retire) head_q <= head_q + 1'b1;
      if (f2_replay) begin
        // The F2 access belongs to the oldest block: back to it.
        iss_q <= head_q;
        acc_kind_q <= f2_q.kind;
        wait_valid_q <= !miss_done && !f2_tlb_wait;
        wait_any_q <= f2_wait_any_i;
        wait_id_q <= f2_wait_id_i;
        resume_fault_q <= miss_done && miss_err && !f2_tlb_wait;
      end else begin
        if (wait_valid_q && wait_done) begin
          wait_valid_q   <= 1'b0;
          resume_fault_q <= wait_err;
        end
        if (issue) begin
          resume_fault_q <= 1'b0;
          acc_kind_q <= acc_next_kind;
          if (blk_done) iss_q <= iss_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) fbq_q[tail_q[FBQ_PTR_W-1:0]] <= req_i;
  end

  // Demand reservation: a replayed access that found every MSHR busy keeps the first one that
  // frees up, so probes cannot take it between the completion and the reissued lookup (with
  // one MSHR, a stream of probes could otherwise hold demand off for many fills).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= 1'b0;
    end else if (kill_all_i) begin
      reserve_q <= 1'b0;
    end else if (f2_lookup_o && !(squash_valid_i && f2_drop)) begin
      reserve_q <= !f2_hit_i && f2_wait_any_i;
    end else if (squash_valid_i && (keep == '0)) begin
      reserve_q <= 1'b0;
    end
  end
  assign dmd_reserve_o = reserve_q;

  logic unused_fields;
  assign unused_fields = ^{blk.br_type, blk.pred_target};

  assign busy_o = (count != '0) || f1_valid_q || f2_valid_q || wait_valid_q || reserve_q;

endmodule
