// wk_rob_commit: commit selection, the head state machine and the commit unit's outputs.
// RUN: up to RETIRE_W complete ops without an event or head action commit in order each cycle;
// a debug-mode entry before the head (resethaltreq, haltreq, step), an interrupt (neither
// before an FU_LSU op that the LSU has been given at the head), an event at the head, or a
// head action (CSR, fence, fence.i, sfence.vma, mret, sret, wfi, dret) leaves RUN. WAIT: a head
// action waits for its condition (SQ drained, D-cache clean done, wake), then commits alone.
// TRAP: trap request or debug-mode entry request to the CSR file. PRE: flush PC after a
// committed op that refetches. FLUSH: the flush is valid for one cycle. Latency: a trap or
// debug entry found in cycle c flushes in c+2; a refetching op committed in y flushes in y+2;
// never a commit output in a flush cycle. doc/debug.rst gives the debug-mode rules.
// Every output is a register except commit_cnt_o, csr_trap_o and csr_dbg_o (from registers);
// ftq_rob_rd_pc_i (the head op's block, read by wk_rob's FTQ port 0) is used in the same cycle.
module wk_rob_commit
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import wk_rob_pkg::*;
#(
    parameter int unsigned RETIRE_W = wk_cfg_pkg::COMMIT_W,
    localparam int unsigned CntW = $clog2(RETIRE_W + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Head slots and the oldest event
    input  wk_rob_slot_t    [    RETIRE_W-1:0] slot_i,
    input  wk_rob_event_t                      ev_i,
    // LSU replay request of this cycle: the op must not commit now
    input  logic                               lsu_rob_replay_valid_i,
    input  wk_rob_ptr_t                        lsu_rob_replay_ptr_i,
    output logic            [RETIRE_CNT_W-1:0] commit_cnt_o,             // ops committed now
    output logic                               flush_now_o,              // the flush cycle
    // CSR file
    input  wk_csr_rob_t                        csr_i,
    input  wk_vaddr_t                          csr_trap_pc_i,            // vector of csr_trap_o
    output wk_rob_trap_t                       csr_trap_o,               // in TRAP
    output wk_rob_dbg_t                        csr_dbg_o,                // in TRAP
    output wk_rob_csr_cmt_t                    csr_cmt_o,                // registered
    // FTQ
    input  wk_vaddr_t                          ftq_rob_rd_pc_i,          // head op's block start
    output wk_ftq_commit_t                     rob_ftq_commit_o,
    // Rename
    output wk_commit_t      [    RETIRE_W-1:0] rob_ren_commit_o,
    // LSU
    input  logic                               lsu_rob_sq_empty_i,       // no committed store
    output logic                               rob_lsu_dclean_req_o,     // fence.i, sfence clean
    input  logic                               lsu_rob_dclean_done_i,
    output logic            [        CntW-1:0] rob_lsu_commit_loads_o,
    output logic            [        CntW-1:0] rob_lsu_commit_stores_o,
    output wk_rob_ptr_t                        rob_lsu_head_o,
    output logic                               rob_lsu_head_valid_o,
    // MMU: an sfence.vma committed (registered pulse)
    output logic                               rob_mmu_sfence_o,
    // Flush, power controller
    output wk_flush_t                          rob_flush_o,
    output logic                               rob_pmu_wfi_idle_o
);

  if (RETIRE_W < 1 || RETIRE_W > 4) begin : g_bad_retire
    $error("wk_rob_commit: RETIRE_W must be 1 to 4");
  end

  typedef enum logic [2:0] {
    ST_RUN   = 3'd0,
    ST_WAIT  = 3'd1,
    ST_TRAP  = 3'd2,
    ST_PRE   = 3'd3,
    ST_FLUSH = 3'd4
  } state_e;

  // What TRAP does with the head op.
  typedef enum logic [2:0] {
    TK_TRAP       = 3'd0,  // trap request; flush to the vector
    TK_REPLAY     = 3'd1,  // no request; flush to the op itself
    TK_DBG_ENTER  = 3'd2,  // debug-mode entry request; flush to the halt entry
    TK_DBG_EBREAK = 3'd3,  // ebreak in debug mode: no request; flush to the halt entry
    TK_DBG_EXC    = 3'd4   // exception in debug mode: no request; flush to the exception entry
  } trap_kind_e;

  // Fetch addresses of the debug ROM's entries in the Debug Module's window.
  localparam wk_vaddr_t DbgHaltPc = wk_vaddr_t'(DBG_WIN_BASE) + wk_vaddr_t'(DBG_HALT_ENTRY_OFF);
  localparam wk_vaddr_t DbgExcPc = wk_vaddr_t'(DBG_WIN_BASE) + wk_vaddr_t'(DBG_EXCEPTION_ENTRY_OFF);

  state_e state_q;
  state_e state_d;

  // ---------------------------------------------------------------------------------------
  // Head registers: the head op when the state machine leaves RUN (datapath, no reset)
  // ---------------------------------------------------------------------------------------
  logic hd_load;
  wk_vaddr_t hd_pc_q;
  wk_rob_kind_e hd_kind_q;
  logic hd_csr_write_q;
  logic hd_interrupt_q;
  trap_kind_e hd_tk_q;
  wk_dbg_cause_e hd_dbg_cause_q;
  logic [4:0] hd_code_q;
  wk_rob_tval_src_e hd_tval_src_q;
  wk_xlen_t hd_tval_q;
  logic fi_clean_q;  // fence.i: the SQ has drained, the clean is requested
  logic hd_clean;  // the head action cleans the D-cache (fence.i)

  // PC of the head op from its FTQ block: xepc of a trap, the replay and refetch PCs.
  wk_vaddr_t hd_pc;

  assign hd_pc = {ftq_rob_rd_pc_i[VADDR_W-1:FETCH_BLOCK_OFF_W], slot_i[0].cmt.pc_off, 1'b0};

  // The op's place in its 32-byte block comes from pc_off, not from the block's start.
  logic unused_start_low;
  assign unused_start_low = ^ftq_rob_rd_pc_i[FETCH_BLOCK_OFF_W-1:0];

  // ---------------------------------------------------------------------------------------
  // Decisions in RUN
  // ---------------------------------------------------------------------------------------
  logic [RETIRE_W-1:0] slot_event;  // the event register's op
  logic [RETIRE_W-1:0] slot_replay;  // flagged in this cycle by a replay request
  logic [RETIRE_W-1:0] slot_ok;
  logic [RETIRE_W-1:0] run_commit;  // normal commit, prefix of slot_ok

  // An op flagged by a replay request in this cycle does not commit either: the request
  // reaches the event register at the end of the cycle, and the op traps from there.
  always_comb begin
    for (int unsigned k = 0; k < RETIRE_W; k++) begin
      slot_event[k] = ev_i.valid && (ev_i.rob_ptr == slot_i[k].ptr);
      slot_replay[k] = lsu_rob_replay_valid_i && (lsu_rob_replay_ptr_i == slot_i[k].ptr);
      slot_ok[k] = slot_i[k].valid && slot_i[k].complete && !slot_event[k] && !slot_replay[k]
                 && (slot_i[k].cmt.kind == RK_NONE);
    end
    for (int unsigned k = 0; k < RETIRE_W; k++) begin
      run_commit[k] = 1'b1;
      for (int unsigned j = 0; j <= k; j++) run_commit[k] = run_commit[k] && slot_ok[j];
    end
  end

  // ---- Debug mode: single step and the entries before the head op
  // step_armed_q: a dret with dcsr.step committed; one op is to retire (or one trap be taken).
  // step_done_q: it has; the next head op enters debug mode instead of executing.
  logic step_armed_q;
  logic step_done_q;
  logic dbg_mode;
  logic dbg_hold;  // a debug entry is due at the next head op: the LSU must not start it
  logic dbg_take;  // debug-mode entry before the head op
  wk_dbg_cause_e dbg_take_cause;

  assign dbg_mode = csr_i.debug_mode;
  assign dbg_hold = !dbg_mode && (step_done_q || csr_i.resethalt);

  // ---- Asynchronous entries (interrupt, haltreq) before the head op
  // The LSU starts a device access, an SC or an AMO, or the walk that sets D, only for the
  // head op while rob_lsu_head_valid_o is high. lsu_given_q: the head op is an FU_LSU op that
  // the LSU has been given in this way, so it may have started; an asynchronous entry then
  // waits until the op has committed or trapped. A replay's flush refetches the same op as
  // the next head, so the flag is kept through it (a store whose walk set D then performs
  // before any interrupt). While an entry is due and the head op has not been given, the head
  // is held, so the LSU never starts it, and the entry is taken before it in the same cycle.
  logic lsu_given_q;
  logic head_open;  // no asynchronous entry is barred before the head op
  logic async_due;  // an interrupt or a halt request is due before the next head op
  logic irq_due;  // an interrupt that may be taken now (not in debug mode, not in a step)
  logic head_hold;  // the LSU must not be given the head op

  assign head_open = !(slot_i[0].cmt.lsu && lsu_given_q);
  assign irq_due = csr_i.irq_valid && !dbg_mode && !step_armed_q;
  assign async_due = irq_due || (csr_i.haltreq && !dbg_mode);
  assign head_hold = dbg_hold || (async_due && !lsu_given_q);

  // haltreq is taken like an interrupt; resethaltreq and step before any head op (held).
  assign dbg_take = (state_q == ST_RUN) && slot_i[0].valid && !dbg_mode
                  && (dbg_hold || (csr_i.haltreq && head_open));

  // The specification's priority: resethaltreq, haltreq, step (the head op does not execute,
  // so none of its own causes apply).
  always_comb begin
    if (csr_i.resethalt) dbg_take_cause = csr_i.resethalt_cause;
    else if (csr_i.haltreq) dbg_take_cause = DBG_CAUSE_HALTREQ;
    else dbg_take_cause = DBG_CAUSE_STEP;
  end

  logic irq_take;  // interrupt before the head op
  logic ev_take;  // the head op traps or replays
  logic act_take;  // the head op has a head action
  logic act_ready;  // and its condition holds now

  // No interrupt in debug mode or during a step (dcsr.stepie is 0).
  assign irq_take = (state_q == ST_RUN) && !dbg_take && irq_due && slot_i[0].valid && head_open;
  assign ev_take = (state_q == ST_RUN) && !dbg_take && !irq_take && slot_i[0].valid
                 && slot_event[0];
  assign act_take = (state_q == ST_RUN) && !dbg_take && !irq_take && !ev_take && !slot_replay[0]
                  && slot_i[0].valid && slot_i[0].complete && (slot_i[0].cmt.kind != RK_NONE);

  // What the event at the head becomes (the event register is a register).
  trap_kind_e    ev_tk;
  wk_dbg_cause_e ev_dbg_cause;

  always_comb begin
    ev_dbg_cause = DBG_CAUSE_EBREAK;
    if (ev_i.replay) begin
      ev_tk = TK_REPLAY;
    end else if (dbg_mode) begin
      ev_tk = ev_i.ebreak ? TK_DBG_EBREAK : TK_DBG_EXC;
    end else if (ev_i.cause == EXC_DBG_TRIGGER) begin
      ev_tk        = TK_DBG_ENTER;
      ev_dbg_cause = DBG_CAUSE_TRIGGER;
    end else if (ev_i.ebreak && csr_i.ebreak_dbg) begin
      ev_tk = TK_DBG_ENTER;
    end else begin
      ev_tk = TK_TRAP;
    end
  end

  // wfi waits for a wake or a halt request; it is a no-op in debug mode and when stepped.
  logic wfi_go;
  assign wfi_go   = csr_i.wake || csr_i.haltreq || dbg_mode || step_armed_q;

  assign hd_clean = (hd_kind_q == RK_FENCE_I);

  always_comb begin
    case (slot_i[0].cmt.kind)
      // sfence.vma and a satp write wait until the committed stores have drained into the
      // D-cache, which the walkers read: every page-table store older than them is seen by
      // the walks after them (the privileged specification orders them by sfence.vma).
      RK_CSR:              act_ready = !slot_i[0].cmt.satp_write || lsu_rob_sq_empty_i;
      RK_FENCE, RK_SFENCE: act_ready = lsu_rob_sq_empty_i;
      RK_WFI:              act_ready = wfi_go;
      // fence.i: always through the clean handshake (the I-cache fills read memory).
      RK_FENCE_I:          act_ready = 1'b0;
      default:             act_ready = 1'b1;
    endcase
  end

  // Head action waiting in WAIT: its condition.
  logic wait_done;

  always_comb begin
    case (hd_kind_q)
      RK_FENCE, RK_SFENCE, RK_CSR: wait_done = lsu_rob_sq_empty_i;
      RK_WFI:                      wait_done = wfi_go;
      RK_FENCE_I:                  wait_done = fi_clean_q && lsu_rob_dclean_done_i;
      default:                     wait_done = 1'b1;
    endcase
  end

  // The head action op commits alone in this cycle.
  logic act_commit;
  assign act_commit = (act_take && act_ready) || ((state_q == ST_WAIT) && wait_done);

  // Kind and refetch need of the head action that commits (from the slot in RUN, from the
  // head registers in WAIT: the same op).
  wk_rob_kind_e act_kind;
  logic         act_refetch;

  always_comb begin
    act_kind = (state_q == ST_WAIT) ? hd_kind_q : slot_i[0].cmt.kind;
    case (act_kind)
      RK_CSR: act_refetch = (state_q == ST_WAIT) ? hd_csr_write_q : slot_i[0].cmt.csr_write;
      RK_FENCE_I, RK_SFENCE, RK_MRET, RK_SRET, RK_DRET: act_refetch = 1'b1;
      default: act_refetch = 1'b0;
    endcase
  end

  logic [RETIRE_W-1:0] commit_vec;

  always_comb begin
    commit_vec = '0;
    if (act_commit) begin
      commit_vec[0] = 1'b1;
    end else if ((state_q == ST_RUN) && !dbg_take && !irq_take && !ev_take && !act_take) begin
      // A step retires one op.
      commit_vec = step_armed_q ? (run_commit & RETIRE_W'(1)) : run_commit;
    end
  end

  always_comb begin
    commit_cnt_o = '0;
    for (int unsigned k = 0; k < RETIRE_W; k++) begin
      commit_cnt_o = commit_cnt_o + RETIRE_CNT_W'(commit_vec[k]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------
  assign hd_load = dbg_take || irq_take || ev_take || act_take;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_RUN: begin
        if (dbg_take || irq_take || ev_take) state_d = ST_TRAP;
        else if (act_take && !act_ready) state_d = ST_WAIT;
        else if (act_commit && act_refetch) state_d = ST_PRE;
      end
      ST_WAIT: begin
        if (wait_done) state_d = act_refetch ? ST_PRE : ST_RUN;
      end
      ST_TRAP:  state_d = ST_FLUSH;
      ST_PRE:   state_d = ST_FLUSH;
      ST_FLUSH: state_d = ST_RUN;
      default:  state_d = ST_RUN;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_RUN;
      fi_clean_q <= 1'b0;
    end else begin
      state_q <= state_d;
      // fence.i: drain the committed stores, then request the clean until it is done.
      if ((state_q == ST_WAIT) && hd_clean && !fi_clean_q) begin
        fi_clean_q <= lsu_rob_sq_empty_i;
      end else if (state_q != ST_WAIT) begin
        fi_clean_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hd_load) begin
      hd_pc_q        <= hd_pc;
      hd_kind_q      <= slot_i[0].cmt.kind;
      hd_csr_write_q <= slot_i[0].cmt.csr_write;
      hd_interrupt_q <= irq_take;
      hd_tk_q        <= (dbg_take ? TK_DBG_ENTER : (irq_take ? TK_TRAP : ev_tk));
      hd_dbg_cause_q <= dbg_take ? dbg_take_cause : ev_dbg_cause;
      hd_code_q      <= irq_take ? csr_i.irq_code : 5'(ev_i.cause);
      hd_tval_src_q  <= irq_take ? TV_VALUE : ev_i.tval_src;
      hd_tval_q      <= irq_take ? '0 : ev_i.tval;
    end
  end

  assign flush_now_o = (state_q == ST_FLUSH);

  // ---------------------------------------------------------------------------------------
  // Trap request (TRAP state; every input a register)
  // ---------------------------------------------------------------------------------------
  wk_xlen_t       trap_tval;
  logic     [4:0] trap_code;

  always_comb begin
    case (hd_tval_src_q)
      TV_PC:       trap_tval = hd_pc_q;
      TV_PC_PLUS2: trap_tval = hd_pc_q + 64'd2;
      default:     trap_tval = hd_tval_q;
    endcase
    // The decoder reports every ecall as from U; the cause adds the privilege.
    if (!hd_interrupt_q && (hd_code_q == 5'(EXC_ECALL_U))) begin
      trap_code = 5'(EXC_ECALL_U) + {3'b0, csr_i.priv};
    end else begin
      trap_code = hd_code_q;
    end
  end

  always_comb begin
    csr_trap_o.valid = (state_q == ST_TRAP) && (hd_tk_q == TK_TRAP);
    csr_trap_o.irq   = hd_interrupt_q;
    csr_trap_o.code  = trap_code;
    csr_trap_o.tval  = trap_tval;
    csr_trap_o.epc   = hd_pc_q;
  end

  always_comb begin
    csr_dbg_o.enter = (state_q == ST_TRAP) && (hd_tk_q == TK_DBG_ENTER);
    csr_dbg_o.cause = hd_dbg_cause_q;
    csr_dbg_o.dpc   = hd_pc_q;
  end

  // ---------------------------------------------------------------------------------------
  // Single step (control state)
  // ---------------------------------------------------------------------------------------
  logic step_arm;  // a dret with dcsr.step commits
  logic step_retire;  // the stepped op retired or trapped
  logic dbg_enter;

  assign step_arm = act_commit && (act_kind == RK_DRET) && csr_i.step;
  assign step_retire = step_armed_q
                     && ((commit_cnt_o != '0) || ((state_q == ST_TRAP) && (hd_tk_q == TK_TRAP)));
  assign dbg_enter = csr_dbg_o.enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_armed_q <= 1'b0;
      step_done_q  <= 1'b0;
    end else if (dbg_enter) begin
      step_armed_q <= 1'b0;
      step_done_q  <= 1'b0;
    end else if (step_arm) begin
      step_armed_q <= 1'b1;
    end else if (step_retire) begin
      step_armed_q <= 1'b0;
      step_done_q  <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flush registers (loaded in TRAP and PRE, valid in FLUSH)
  // ---------------------------------------------------------------------------------------
  wk_flush_kind_e flush_kind_q;
  wk_vaddr_t      flush_pc_q;
  wk_flush_kind_e flush_kind_d;
  wk_vaddr_t      flush_pc_d;
  wk_vaddr_t      next_pc;

  // Every op that refetches the next PC (CSR op, fence.i, sfence.vma) is a 32-bit instruction.
  assign next_pc = hd_pc_q + 64'd4;

  always_comb begin
    if (state_q == ST_TRAP) begin
      flush_kind_d = FLUSH_TRAP;
      case (hd_tk_q)
        TK_REPLAY: begin
          flush_kind_d = FLUSH_REPLAY;
          flush_pc_d   = hd_pc_q;
        end
        TK_TRAP:                     flush_pc_d = csr_trap_pc_i;
        TK_DBG_ENTER, TK_DBG_EBREAK: flush_pc_d = DbgHaltPc;
        default:                     flush_pc_d = DbgExcPc;
      endcase
    end else begin
      case (hd_kind_q)
        RK_MRET: begin
          flush_kind_d = FLUSH_XRET;
          flush_pc_d   = csr_i.mepc;
        end
        RK_SRET: begin
          flush_kind_d = FLUSH_XRET;
          flush_pc_d   = csr_i.sepc;
        end
        RK_DRET: begin
          flush_kind_d = FLUSH_XRET;
          flush_pc_d   = csr_i.dpc;
        end
        RK_FENCE_I: begin
          flush_kind_d = FLUSH_FENCE_I;
          flush_pc_d   = next_pc;
        end
        default: begin
          flush_kind_d = FLUSH_REFETCH;
          flush_pc_d   = next_pc;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_TRAP) || (state_q == ST_PRE)) begin
      flush_kind_q <= flush_kind_d;
      flush_pc_q   <= flush_pc_d;
    end
  end

  always_comb begin
    rob_flush_o.valid = (state_q == ST_FLUSH);
    rob_flush_o.kind  = flush_kind_q;
    rob_flush_o.pc    = flush_pc_q;
  end

  // ---------------------------------------------------------------------------------------
  // Commit output registers (valid in the cycle after the commit)
  // ---------------------------------------------------------------------------------------
  wk_commit_t      [RETIRE_W-1:0] ren_commit_d;
  wk_ftq_commit_t                 ftq_commit_d;
  logic            [    CntW-1:0] loads_d;
  logic            [    CntW-1:0] stores_d;
  wk_rob_csr_cmt_t                csr_cmt_d;

  always_comb begin
    ftq_commit_d = '0;
    loads_d      = '0;
    stores_d     = '0;
    csr_cmt_d    = '0;
    for (int unsigned k = 0; k < RETIRE_W; k++) begin
      ren_commit_d[k].valid    = commit_vec[k];
      ren_commit_d[k].rd_we    = slot_i[k].cmt.rd_we;
      ren_commit_d[k].rd_fp    = slot_i[k].cmt.rd_fp;
      ren_commit_d[k].ldst     = slot_i[k].cmt.ldst;
      ren_commit_d[k].pdst     = slot_i[k].cmt.pdst;
      ren_commit_d[k].old_pdst = slot_i[k].cmt.old_pdst;
      ren_commit_d[k].is_load  = slot_i[k].cmt.is_load;
      ren_commit_d[k].is_store = slot_i[k].cmt.is_store;
      ren_commit_d[k].br_alloc = slot_i[k].cmt.br_alloc;
      ren_commit_d[k].br_tag   = slot_i[k].cmt.br_tag;
      if (commit_vec[k]) begin
        // The youngest committed op names the FTQ block.
        ftq_commit_d.valid     = 1'b1;
        ftq_commit_d.ftq_idx   = slot_i[k].cmt.ftq_idx;
        ftq_commit_d.block_end = slot_i[k].cmt.ftq_last;
        loads_d                = loads_d + CntW'(slot_i[k].cmt.is_load);
        stores_d               = stores_d + CntW'(slot_i[k].cmt.is_store);
        if (slot_i[k].cmt.rd_we && slot_i[k].cmt.rd_fp) csr_cmt_d.fp_dirty = 1'b1;
        if (slot_i[k].fflags != '0) csr_cmt_d.fp_dirty = 1'b1;
        csr_cmt_d.fflags = csr_cmt_d.fflags | slot_i[k].fflags;
      end
    end
    csr_cmt_d.retired    = commit_cnt_o;
    csr_cmt_d.csr_commit = act_commit && (act_kind == RK_CSR);
    csr_cmt_d.mret       = act_commit && (act_kind == RK_MRET);
    csr_cmt_d.sret       = act_commit && (act_kind == RK_SRET);
    csr_cmt_d.dret       = act_commit && (act_kind == RK_DRET);
  end

  wk_commit_t      [RETIRE_W-1:0] ren_commit_q;
  wk_ftq_commit_t                 ftq_commit_q;
  logic            [    CntW-1:0] loads_q;
  logic            [    CntW-1:0] stores_q;
  wk_rob_csr_cmt_t                csr_cmt_q;

  // The valid bits and counts are control state; the payload is written every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ren_commit_q <= '0;
      ftq_commit_q <= '0;
      loads_q      <= '0;
      stores_q     <= '0;
      csr_cmt_q    <= '0;
    end else begin
      ren_commit_q <= ren_commit_d;
      ftq_commit_q <= ftq_commit_d;
      loads_q      <= loads_d;
      stores_q     <= stores_d;
      csr_cmt_q    <= csr_cmt_d;
    end
  end

  assign rob_ren_commit_o        = ren_commit_q;
  assign rob_ftq_commit_o        = ftq_commit_q;
  assign rob_lsu_commit_loads_o  = loads_q;
  assign rob_lsu_commit_stores_o = stores_q;
  assign csr_cmt_o               = csr_cmt_q;

  // The LSU may perform the head op (device access, SC, AMO) only in RUN: after a trap or a
  // head action is decided, the ops behind the head are about to be flushed. While a debug
  // entry or an interrupt is due before the head op (head_hold), it may not be started.
  assign rob_lsu_head_o          = slot_i[0].ptr;
  assign rob_lsu_head_valid_o    = slot_i[0].valid && (state_q == ST_RUN) && !head_hold;
  assign rob_lsu_dclean_req_o    = (state_q == ST_WAIT) && hd_clean && fi_clean_q;
  assign rob_pmu_wfi_idle_o      = (state_q == ST_WAIT) && (hd_kind_q == RK_WFI) && !wfi_go;

  // The head moves only by a commit (slot 0 commits first); a flush other than a replay brings
  // a new op to the head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsu_given_q <= 1'b0;
    end else if (commit_vec[0]) begin
      lsu_given_q <= 1'b0;
    end else if (flush_now_o && (flush_kind_q != FLUSH_REPLAY)) begin
      lsu_given_q <= 1'b0;
    end else if (rob_lsu_head_valid_o && slot_i[0].cmt.lsu) begin
      lsu_given_q <= 1'b1;
    end
  end

  // sfence.vma commit pulse, in the cycle after the commit (PRE): the MMU flushes its TLBs and
  // walk cache then, before the refetch of the next instruction.
  logic sfence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_q <= 1'b0;
    end else begin
      sfence_q <= act_commit && (act_kind == RK_SFENCE);
    end
  end

  assign rob_mmu_sfence_o = sfence_q;

  // The privilege rules of the head ops are checked at allocation.
  logic unused_csr;
  assign unused_csr = ^{csr_i.tw, csr_i.tsr, csr_i.tvm};

endmodule
