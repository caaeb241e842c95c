// tb_csr: unit test of the commit unit's CSR file, traps and interrupts (doc/rob.rst).
// wk_rob runs a random program (tb_csr_pkg::wk_csr_prog) fetched and dispatched by a model
// front end, executed by model units with random latencies, LSU exceptions, replays, branch
// mispredicts, random interrupt lines and performance events. Every retire record is checked
// against wk_csr_ref_model, written from the privileged specification: program order, CSR read
// values and legality, trap causes, tval, delegation, vectors, privilege changes, minstret, and
// every flush PC. The bound checkers run too. A reset is applied in the middle of the run.
// Plusargs: +cycles=N (default 200000).
module tb_csr;

  import wk_pkg::*;
  import wk_rob_pkg::*;
  import wk_retire_pkg::*;
  import tb_csr_pkg::*;

  localparam int unsigned DW = wk_cfg_pkg::DECODE_W;
  localparam int unsigned CW = wk_cfg_pkg::COMMIT_W;
  localparam int unsigned NE = wk_cfg_pkg::ROB_ENTRIES;
  localparam int unsigned NF = wk_cfg_pkg::FTQ_ENTRIES;
  localparam logic [63:0] BootPc = 64'h8000_0000;
  localparam logic [63:0] HartId = 64'h5;
  localparam int unsigned IrqWindow = 10;  // cycles from a line change to a decision on it

  // ---------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic           [                     DW-1:0] dis_valid;
  wk_uop_t        [                     DW-1:0] dis_uop;
  wk_rob_ptr_t                                  rob_tail;
  logic           [           $clog2(NE+1)-1:0] rob_free;
  logic                                         rob_empty;
  wk_complete_t   [                        2:0] exu_cpl;
  wk_complete_t   [                        1:0] lsu_cpl;
  wk_complete_t                                 fpu_cpl;
  wk_br_update_t                                br;
  logic                                         replay_valid;
  wk_rob_ptr_t                                  replay_ptr;
  logic                                         sq_empty;
  logic                                         dclean_req;
  logic                                         dclean_done;
  logic           [           $clog2(CW+1)-1:0] cmt_loads;
  logic           [           $clog2(CW+1)-1:0] cmt_stores;
  wk_rob_ptr_t                                  lsu_head;
  logic                                         lsu_head_valid;
  wk_commit_t     [                     CW-1:0] ren_commit;
  wk_ftq_commit_t                               ftq_commit;
  wk_ftq_idx_t                                  ftq_rd_idx;
  wk_vaddr_t                                    ftq_rd_pc;
  wk_flush_t                                    flush;
  wk_csr_req_t                                  csr_req;
  wk_csr_rsp_t                                  csr_rsp;
  wk_csr_state_t                                csr_state;
  wk_pmp_cfg_t    [wk_cfg_pkg::PMP_REGIONS-1:0] pmp_cfg;
  wk_pmp_addr_t   [wk_cfg_pkg::PMP_REGIONS-1:0] pmp_addr;
  wk_events_t                                   events;
  wk_evt_count_t                                occ;
  logic                                         bus_error_irq;
  logic                                         wfi_idle;
  logic                                         wake;
  wk_retire_t     [                     CW-1:0] trace;
  logic           [                        3:0] irq_en;
  logic                                         be_valid;
  logic           [                        1:0] be_resp;
  logic           [                        3:0] be_id;
  wk_paddr_t                                    be_addr;
  logic                                         le_valid;  // store dropped at the LSU drain
  wk_paddr_t                                    le_addr;
  logic                                         irq_m_ext;
  logic                                         irq_s_ext;
  logic                                         irq_m_timer;
  logic                                         irq_m_soft;
  logic           [                       63:0] time_v;

  wk_rob u_dut (
      .clk_i                  (clk),
      .clk_irq_i              (clk),
      .rst_ni                 (rst_n),
      .hart_id_i              (HartId),
      .time_i                 (time_v),
      .irq_m_ext_i            (irq_m_ext),
      .irq_s_ext_i            (irq_s_ext),
      .irq_m_timer_i          (irq_m_timer),
      .irq_m_soft_i           (irq_m_soft),
      .dm_core_haltreq_i      (1'b0),
      .dm_core_resethaltreq_i (1'b0),
      .csr_stoptime_o         (),
      .dis_rob_valid_i        (dis_valid),
      .dis_rob_uop_i          (dis_uop),
      .rob_dis_tail_o         (rob_tail),
      .rob_dis_free_o         (rob_free),
      .rob_dis_empty_o        (rob_empty),
      .exu_rob_complete_i     (exu_cpl),
      .lsu_rob_complete_i     (lsu_cpl),
      .fpu_rob_complete_i     (fpu_cpl),
      .exu_br_update_i        (br),
      .lsu_rob_replay_valid_i (replay_valid),
      .lsu_rob_replay_ptr_i   (replay_ptr),
      .lsu_rob_sq_empty_i     (sq_empty),
      .rob_lsu_dclean_req_o   (dclean_req),
      .lsu_rob_dclean_done_i  (dclean_done),
      .rob_lsu_commit_loads_o (cmt_loads),
      .rob_lsu_commit_stores_o(cmt_stores),
      .rob_lsu_head_o         (lsu_head),
      .rob_lsu_head_valid_o   (lsu_head_valid),
      .rob_ren_commit_o       (ren_commit),
      .rob_ftq_commit_o       (ftq_commit),
      .rob_ftq_rd_idx_o       (ftq_rd_idx),
      .ftq_rob_rd_pc_i        (ftq_rd_pc),
      .rob_flush_o            (flush),
      .exu_csr_req_i          (csr_req),
      .csr_exu_rsp_o          (csr_rsp),
      .csr_state_o            (csr_state),
      .csr_mmu_pmp_cfg_o      (pmp_cfg),
      .csr_mmu_pmp_addr_o     (pmp_addr),
      .csr_mmu_adue_o         (),
      .evt_csr_events_i       (events),
      .evt_csr_occ_i          (occ),
      .biu_csr_buserr_valid_i (be_valid),
      .biu_csr_buserr_resp_i  (be_resp),
      .biu_csr_buserr_id_i    (be_id),
      .biu_csr_buserr_addr_i  (be_addr),
      .lsu_csr_buserr_valid_i (le_valid),
      .lsu_csr_buserr_addr_i  (le_addr),
      .bus_error_irq_o        (bus_error_irq),
      .rob_pmu_wfi_idle_o     (wfi_idle),
      .csr_pmu_wake_o         (wake),
      .csr_pmu_irq_en_o       (irq_en)
  );

  // ---------------------------------------------------------------------------------------
  // Model FTQ: the start PC of each block, read combinationally
  // ---------------------------------------------------------------------------------------
  logic [63:0] ftq_start[NF];
  wk_vaddr_t ftq_start_pc[NF];
  int ftq_head, ftq_tail, ftq_count;

  assign ftq_rd_pc = ftq_start[ftq_rd_idx];
  for (genvar f = 0; f < NF; f++) begin : g_ftq_pc
    assign ftq_start_pc[f] = ftq_start[f];
  end

  // The retire trace is rebuilt by the testbench's shadow (dv/monitor) from the commit unit's
  // signals, the model units' side records of each completion and the model FTQ.
  wk_retire_side_t [5:0] cpl_side;  // side records of the completions, as the ports

  wk_retire_shadow #(
      .Entries   (NE),
      .DispatchW (DW),
      .RetireW   (CW),
      .FtqEntries(NF)
  ) u_retire_shadow (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_valid_i (u_dut.alloc_valid),
      .alloc_ptr_i   (u_dut.alloc_ptr),
      .dis_rob_uop_i (dis_uop),
      .cpl_i         (u_dut.cpl),
      .cpl_take_i    (u_dut.cpl_take),
      .side_i        (cpl_side),
      .slot_i        (u_dut.slot),
      .commit_vec_i  (u_dut.u_commit.commit_vec),
      .ftq_start_pc_i(ftq_start_pc),
      .priv_i        (u_dut.csr_rob.priv),
      .hd_load_i     (u_dut.u_commit.hd_load),
      .trap_i        (u_dut.rob_csr_trap),
      .trace_o       (trace)
  );

  // ---------------------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [63:0] pc;
    op_desc_t    d;
    int          ftq_idx;
    logic        last;
    logic        pred_taken;
  } fetched_t;

  typedef struct packed {
    wk_rob_ptr_t ptr;
    fetched_t    f;
    dyn_t        dy;
    bit          needs_cpl;   // goes to an execution port
    bit          done;        // completion sent
    int          port;
    longint      due;
    longint      dispatched;
    bit          csr_sent;
    bit          mispredict;
  } op_t;

  wk_csr_prog             prog;
  wk_csr_ref_model        model;
  fetched_t               fb               [$];  // fetched, not yet dispatched
  op_t                    inflight         [$];  // dispatched, in program order
  op_t                    group            [$];  // the group driven in this cycle
  logic            [63:0] fetch_pc;
  longint                 cycle;
  int                     errors;
  int                     committed_stores;
  int                     dclean_wait;
  int                     wfi_cycles;
  int n_mispredict, n_replay, n_flush, n_wfi_wake, n_fence_i;
  int csr_pending;  // index of the CSR op whose response is sampled, or -1
  bit sq_prev1, sq_prev2, wake_prev1, wake_prev2, wake_prev3;
  int n_dclean_done;
  int n_replay_race;
  // Bus-error status model (registers.rst, wkbuserr): the first error since the last clear.
  // While a write of wkbuserr is between its read and its write (st_hold), errors wait in
  // st_late in arrival order; they are recorded after the write, or after the op's drop.
  typedef struct {
    bit          drain;
    logic [1:0]  resp;
    logic [3:0]  id;
    logic [63:0] line;
  } buserr_ev_t;
  bit st_pending, st_overflow, st_drain;
  logic [1:0] st_resp;
  logic [3:0] st_id;
  logic [63:0] st_line;
  bit st_hold;
  buserr_ev_t st_late[$];
  int n_buserr, n_buserr_clear, n_drain_err, n_buserr_late;
  int           n_ret_kind                                [16];
  int           n_trap_kind                               [16];
  int           n_priv                                    [ 4];
  logic   [3:0] line_val;  // MEIP, SEIP, MTIP, MSIP lines
  longint       line_rise                                 [ 4];
  longint       line_high                                 [ 4];
  longint       line_change                               [ 4];

  function automatic wk_rob_ptr_t ptr_plus(wk_rob_ptr_t p, int unsigned k);
    int unsigned q = (32'(p.wrap) * NE + 32'(p.idx) + k) % (2 * NE);
    wk_rob_ptr_t r;
    r.wrap = (q >= NE);
    r.idx  = ROB_IDX_W'(r.wrap ? q - NE : q);
    return r;
  endfunction

  // mip bits of the lines that may have been seen, and of those stably seen.
  function automatic void line_state(output logic [11:0] recent, output logic [11:0] stable);
    int bitpos[4] = '{11, 9, 7, 3};
    recent = '0;
    stable = '0;
    for (int l = 0; l < 4; l++) begin
      recent[bitpos[l]] = line_val[l] || (cycle - line_high[l] <= IrqWindow);
      stable[bitpos[l]] = line_val[l] && (cycle - line_rise[l] >= IrqWindow);
    end
  endfunction

  function automatic wk_uop_t make_uop(fetched_t f, wk_rob_ptr_t ptr);
    wk_uop_t  u = '0;
    op_desc_t d = f.d;
    u.insn       = d.insn;
    u.is_rvc     = d.is_rvc;
    u.ftq_idx    = FTQ_IDX_W'(f.ftq_idx);
    u.pc_off     = f.pc[4:1];
    u.ftq_last   = f.last;
    u.pred_taken = f.pred_taken;
    u.rob_ptr    = ptr;
    u.ldst       = d.rd;
    u.rd_we      = d.rd_we;
    u.pdst       = PREG_W'($urandom());
    u.old_pdst   = PREG_W'($urandom());
    u.mem_size   = 2'($urandom());
    u.op         = OP_NOP;
    u.fu         = FU_NONE;
    case (d.kind)
      K_ALU: begin
        u.op = OP_ADD;
        u.fu = FU_ALU;
        u.iq = IQ_INT;
      end
      K_LOAD: begin
        u.op = OP_LOAD;
        u.fu = FU_LSU;
        u.iq = IQ_MEM;
      end
      K_STORE: begin
        u.op = OP_STORE;
        u.fu = FU_LSU;
        u.iq = IQ_MEM;
      end
      K_BRANCH: begin
        u.op       = OP_BEQ;
        u.fu       = FU_BRU;
        u.iq       = IQ_INT;
        u.br_alloc = 1'b1;
      end
      K_CSR: begin
        u.op        = d.csr_op;
        u.fu        = FU_CSR;
        u.iq        = IQ_INT;
        u.csr_imm   = d.csr_imm;
        u.imm       = {15'b0, d.rs1, d.csr_addr};
        u.lrs1      = d.rs1;
        u.rs1_used  = !d.csr_imm;
        u.serialize = 1'b1;
      end
      K_ECALL: begin
        u.op        = OP_ECALL;
        u.exc_valid = d.exc_flag;
        u.exc_cause = EXC_ECALL_U;
      end
      K_EBREAK: begin
        u.op        = OP_EBREAK;
        u.exc_valid = d.exc_flag;
        u.exc_cause = EXC_BREAKPOINT;
      end
      K_ILLEGAL: begin
        u.exc_valid = 1'b1;
        u.exc_cause = EXC_ILLEGAL;
      end
      K_IFAULT: begin
        u.exc_valid = 1'b1;
        u.exc_cause = EXC_INSN_ACCESS;
      end
      K_MRET:    u.op = OP_MRET;
      K_SRET:    u.op = OP_SRET;
      K_WFI:     u.op = OP_WFI;
      K_FENCE:   u.op = OP_FENCE;
      K_FENCE_I: u.op = OP_FENCE_I;
      K_SFENCE: begin
        u.op = OP_SFENCE;
        u.fu = FU_LSU;
        u.iq = IQ_MEM;
      end
      default:   ;
    endcase
    return u;
  endfunction

  // Dynamic outcome of executing an op (data, memory access, exception).
  function automatic dyn_t execute(op_desc_t d);
    dyn_t dy = '0;
    dy.data = {$urandom(), $urandom()};
    dy.operand = {$urandom(), $urandom()};
    case ($urandom_range(
        0, 5
    ))
      0: dy.operand = '0;
      1: dy.operand = '1;
      2: dy.operand = 64'(1) << $urandom_range(0, 63);
      default: ;
    endcase
    // Status writes mostly touch the fields that move privilege and trap rules.
    if (d.kind == K_CSR && d.csr_addr == 12'h300 && $urandom_range(0, 1) == 0) begin
      dy.operand = 64'($urandom()) & 64'h0070_19AA;
    end
    // Counter enables: machine mostly on, supervisor mixed, so that both checks are reached.
    if (d.kind == K_CSR && d.csr_addr == 12'h306 && $urandom_range(0, 1) == 0) dy.operand = '1;
    if (d.kind == K_CSR && d.csr_addr == 12'h106 && $urandom_range(0, 1) == 0) dy.operand = '0;
    // Keep the machine external interrupt enabled, so that a wfi can always be woken.
    if (d.kind == K_CSR && d.csr_addr == 12'h304 && !d.csr_imm) begin
      if (d.csr_op == OP_CSRRC) dy.operand[11] = 1'b0;
      else dy.operand[11] = 1'b1;
    end
    if (d.kind == K_LOAD || d.kind == K_STORE) begin
      dy.mem_valid = 1'b1;
      dy.mem_we    = (d.kind == K_STORE);
      dy.mem_addr  = {$urandom(), $urandom()};
      dy.mem_wdata = dy.mem_we ? {$urandom(), $urandom()} : '0;
      if ($urandom_range(0, 99) < 4) begin
        dy.exc = 1'b1;
        dy.tval = {$urandom(), $urandom()};
        dy.mem_valid = 1'b0;
        dy.mem_we = 1'b0;
        dy.mem_addr = '0;
        dy.mem_wdata = '0;
        case ($urandom_range(
            0, 2
        ))
          0: dy.cause = (d.kind == K_LOAD) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
          1: dy.cause = (d.kind == K_LOAD) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
          default: dy.cause = (d.kind == K_LOAD) ? EXC_LOAD_PAGE : EXC_STORE_PAGE;
        endcase
      end
    end
    if (d.kind == K_SFENCE) dy.data = '0;
    // Branches mostly go their usual way; the others break loops in the random program.
    dy.taken = ($urandom_range(0, 3) == 0) ? !d.taken : d.taken;
    return dy;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
    if (errors >= 10) $fatal(1, "tb_csr: too many errors");
  endtask

  // ---------------------------------------------------------------------------------------
  // Environment reset
  // ---------------------------------------------------------------------------------------
  task automatic env_reset();
    fb.delete();
    inflight.delete();
    group.delete();
    fetch_pc = BootPc;
    ftq_head = 0;
    ftq_tail = 0;
    ftq_count = 0;
    committed_stores = 0;
    dclean_wait = -1;
    wfi_cycles = 0;
    csr_pending = -1;
    n_dclean_done = 0;
    {st_pending, st_overflow, st_drain, st_resp, st_id, st_line} = '0;
    st_hold = 1'b0;
    st_late.delete();
    be_valid <= 1'b0;
    le_valid <= 1'b0;
    dis_valid <= '0;
    dis_uop <= '0;
    exu_cpl <= '0;
    lsu_cpl <= '0;
    fpu_cpl <= '0;
    cpl_side <= '0;
    br <= '0;
    replay_valid <= 1'b0;
    replay_ptr <= '0;
    dclean_done <= 1'b0;
    csr_req <= '0;
    model.reset(BootPc);
  endtask

  // ---------------------------------------------------------------------------------------
  // One cycle of the environment, at the rising edge, from the values of the ending cycle
  // ---------------------------------------------------------------------------------------
  task automatic env_cycle();
    bit killed;
    logic [1:0] be_clear;  // a committed wkbuserr write clears {OVERFLOW, PENDING} now
    wk_rob_ptr_t tail_next;
    int unsigned avail;
    logic [11:0] recent, stable;

    // Inputs and wake of the ending cycle and of the one before, for the head-action checks
    // (a record in this cycle was committed in the one before).
    sq_prev2   = sq_prev1;
    sq_prev1   = sq_empty;
    wake_prev3 = wake_prev2;
    wake_prev2 = wake_prev1;
    wake_prev1 = wake;
    if (dclean_done) n_dclean_done++;
    // Coverage: a replay request for a complete op at the head slots (it must not commit).
    for (int k = 0; k < CW; k++) begin
      if (u_dut.u_commit.slot_replay[k] && u_dut.slot[k].valid && u_dut.slot[k].complete) begin
        n_replay_race++;
      end
    end

    // Bus-error interrupt output against the status model (as of the ending cycle).
    // The interrupt is high for a recorded error and for one waiting for a write.
    if (bus_error_irq !== (st_pending || st_late.size() != 0)) begin
      fail("bus_error_irq differs from the status model");
    end
    be_clear = 2'b00;

    // Retire records, in order, against the model.
    line_state(recent, stable);
    for (int k = 0; k < CW; k++) begin
      if (trace[k].valid) begin
        string err;
        if (inflight.size() == 0) begin
          fail("retire record with no op in flight");
          break;
        end
        err = model.step(trace[k], inflight[0].f.d, inflight[0].dy, recent, stable);
        if (err != "") begin
          fail($sformatf(
               "record %0d at pc %h (%s csr %h op %s rs1 %0d, priv %0d): %s",
               k,
               trace[k].pc,
               inflight[0].f.d.kind.name(),
               inflight[0].f.d.csr_addr,
               inflight[0].f.d.csr_op.name(),
               inflight[0].f.d.rs1,
               model.priv,
               err
               ));
        end
        if (!trace[k].trap) begin
          case (inflight[0].f.d.kind)
            // only a fence that orders stores before loads waits for the SQ (lsu section)
            K_FENCE: begin
              logic [31:0] fi = inflight[0].f.d.insn;
              bit tso = (fi[31:28] == 4'b1000) && (fi[27:20] == 8'h33);
              if (fi[24] && fi[21] && !tso && !sq_prev2) begin
                fail("fence w,r committed with committed stores in the SQ");
              end
            end
            K_FENCE_I: begin
              if (!sq_prev2) fail("fence.i committed with committed stores in the SQ");
              if (n_dclean_done == 0) fail("fence.i committed without a D-cache clean");
              n_dclean_done = 0;
            end
            // The commit uses the wake of the cycle before it (a register).
            K_WFI: begin
              if (!wake_prev2 && !wake_prev3) fail("wfi committed with no interrupt pending");
            end
            default: ;
          endcase
        end
        // A committed write of wkbuserr is applied in this cycle (one after the commit):
        // its one bits clear.
        if (!trace[k].trap && inflight[0].f.d.kind == K_CSR && inflight[0].f.d.csr_addr == 12'h7C1
            && (inflight[0].f.d.csr_op == OP_CSRRW || inflight[0].f.d.rs1 != 0)) begin
          logic [63:0] opnd = inflight[0].f.d.csr_imm ? 64'(inflight[0].f.d.rs1)
                                                      : inflight[0].dy.operand;
          logic [63:0] wv;
          case (inflight[0].f.d.csr_op)
            OP_CSRRS: wv = inflight[0].dy.data | opnd;
            OP_CSRRC: wv = inflight[0].dy.data & ~opnd;
            default:  wv = opnd;
          endcase
          be_clear = {wv[0] || wv[1], wv[0]};
          n_buserr_clear++;
          st_hold = 1'b0;
        end
        // An op that traps writes nothing: the errors that waited for it are recorded.
        if (trace[k].trap) st_hold = 1'b0;
        if (trace[k].trap) n_trap_kind[inflight[0].f.d.kind]++;
        else n_ret_kind[inflight[0].f.d.kind]++;
        n_priv[trace[k].priv]++;
        if (!trace[k].trap) void'(inflight.pop_front());
      end
    end

    // Status model: the errors of the ending cycle join the waiting ones, in order; unless a
    // write of wkbuserr is still between its read and its write, the clear of this cycle is
    // applied, then every waiting error in order, each recorded when PENDING is clear and
    // counted as OVERFLOW otherwise.
    begin
      buserr_ev_t ev;
      if (be_valid) begin
        ev.drain = 1'b0;
        ev.resp  = be_resp;
        ev.id    = be_id;
        ev.line  = {8'b0, be_addr[55:6], 6'b0};
        st_late.push_back(ev);
      end
      if (le_valid) begin
        ev.drain = 1'b1;
        ev.resp  = '0;
        ev.id    = '0;
        ev.line  = {8'b0, le_addr[55:6], 6'b0};
        st_late.push_back(ev);
      end
      if (st_hold) begin
        if (be_valid || le_valid) n_buserr_late++;
      end else begin
        if (be_clear[0]) st_pending = 1'b0;
        if (be_clear[1]) st_overflow = 1'b0;
        foreach (st_late[i]) begin
          if (st_pending) begin
            st_overflow = 1'b1;
          end else begin
            st_pending = 1'b1;
            st_drain   = st_late[i].drain;
            st_resp    = st_late[i].resp;
            st_id      = st_late[i].id;
            st_line    = st_late[i].line;
          end
        end
        st_late.delete();
      end
    end
    be_valid <= 1'b0;
    le_valid <= 1'b0;
    // Errors are more frequent while a write of wkbuserr is between its read and its write.
    if ($urandom_range(0, st_hold ? 5 : 999) == 0) begin
      le_valid <= 1'b1;
      le_addr  <= wk_paddr_t'({$urandom(), $urandom()});
      n_drain_err++;
    end
    if ($urandom_range(0, st_hold ? 3 : 799) == 0) begin
      be_valid <= 1'b1;
      be_resp  <= 2'($urandom_range(2, 3));
      be_id    <= 4'($urandom());
      be_addr  <= wk_paddr_t'({$urandom(), $urandom()});
      n_buserr++;
    end

    // FTQ frees the blocks older than the committed op's, and that one at its end.
    if (ftq_commit.valid) begin
      while (ftq_count > 0 && ftq_head != int'(ftq_commit.ftq_idx)) begin
        ftq_head = (ftq_head + 1) % NF;
        ftq_count--;
      end
      if (ftq_commit.block_end && ftq_count > 0) begin
        ftq_head = (ftq_head + 1) % NF;
        ftq_count--;
      end
    end

    // Committed stores drain.
    committed_stores += int'(cmt_stores);
    if (committed_stores > 0 && $urandom_range(0, 2) == 0) committed_stores--;

    killed = 1'b0;
    if (flush.valid) begin
      n_flush++;
      if (flush.pc !== model.pc) fail($sformatf("flush pc %h, model pc %h", flush.pc, model.pc));
      if (flush.kind == FLUSH_FENCE_I) n_fence_i++;
      if (flush.kind == FLUSH_REPLAY) n_replay++;
      fb.delete();
      inflight.delete();
      fetch_pc = flush.pc;
      ftq_head = 0;
      ftq_tail = 0;
      ftq_count = 0;
      csr_pending = -1;
      st_hold = 1'b0;
      killed = 1'b1;
    end else if (br.valid && br.mispredict) begin
      // Remove the ops younger than the branch; fetch restarts at the correct target.
      while (inflight.size() > 0 && rob_older(
          br.rob_ptr, inflight[$].ptr
      )) begin
        void'(inflight.pop_back());
      end
      fb.delete();
      fetch_pc  = br.target;
      ftq_tail  = (int'(br.ftq_idx) + 1) % NF;
      ftq_count = (int'(br.ftq_idx) - ftq_head + NF) % NF + 1;
      if (csr_pending >= inflight.size()) csr_pending = -1;
      n_mispredict++;
      killed = 1'b1;
    end

    // The group of this cycle was allocated unless killed.
    if (!killed) begin
      foreach (group[i]) inflight.push_back(group[i]);
    end
    tail_next = killed ? rob_tail : ptr_plus(rob_tail, group.size());
    avail = killed ? 0 : 32'(rob_free) - group.size();
    group.delete();

    // CSR response sampled in the request cycle: complete on port 0 next cycle.
    if (csr_pending >= 0) begin
      inflight[csr_pending].dy.data   = csr_rsp.rdata;
      inflight[csr_pending].dy.exc    = csr_rsp.illegal;
      inflight[csr_pending].dy.cause  = EXC_ILLEGAL;
      inflight[csr_pending].due       = cycle + 1;
      inflight[csr_pending].port      = 0;
      inflight[csr_pending].needs_cpl = 1'b1;
      csr_pending                     = -1;
    end
    csr_req <= '0;

    // Completions for the next cycle: the earliest due op per port.
    begin
      wk_complete_t c[6];
      wk_retire_side_t sd[6];
      int pick[6];
      wk_br_update_t b = '0;
      for (int p = 0; p < 6; p++) begin
        c[p] = '0;
        sd[p] = '0;
        pick[p] = -1;
      end
      foreach (inflight[i]) begin
        if (inflight[i].needs_cpl && !inflight[i].done && inflight[i].due <= cycle + 1
            && pick[inflight[i].port] < 0) begin
          pick[inflight[i].port] = i;
        end
      end
      for (int p = 0; p < 6; p++) begin
        if (pick[p] >= 0) begin
          op_t o = inflight[pick[p]];
          c[p].valid = 1'b1;
          c[p].rob_ptr = o.ptr;
          c[p].exc_valid = o.dy.exc;
          c[p].exc_cause = o.dy.cause;
          c[p].tval = (p == 0) ? '0 : o.dy.tval;
          sd[p].data = o.dy.data;
          sd[p].mem_valid = o.dy.mem_valid;
          sd[p].mem_we = o.dy.mem_we;
          sd[p].mem_addr = o.dy.mem_addr;
          sd[p].mem_wdata = o.dy.mem_wdata;
          inflight[pick[p]].done = 1'b1;
          if (p == 2 && o.mispredict) begin
            b.valid      = 1'b1;
            b.mispredict = 1'b1;
            b.rob_ptr    = o.ptr;
            b.ftq_idx    = FTQ_IDX_W'(o.f.ftq_idx);
            b.target     = o.dy.taken ? o.f.d.target : o.f.pc + (o.f.d.is_rvc ? 64'd2 : 64'd4);
          end
        end
      end
      exu_cpl <= {c[2], c[1], c[0]};
      lsu_cpl <= {c[4], c[3]};
      fpu_cpl <= c[5];
      cpl_side <= {sd[5], sd[4], sd[3], sd[2], sd[1], sd[0]};
      br <= b;
    end

    // CSR request: the head op, at least two cycles after its dispatch.
    if (inflight.size() > 0 && inflight[0].f.d.kind == K_CSR && !inflight[0].csr_sent
        && cycle >= inflight[0].dispatched + 2 && $urandom_range(
            0, 1
        ) == 0) begin
      wk_csr_req_t q = '0;
      op_desc_t d = inflight[0].f.d;
      q.valid = 1'b1;
      q.op = d.csr_op;
      q.addr = d.csr_addr;
      q.operand = d.csr_imm ? 64'(d.rs1) : inflight[0].dy.operand;
      q.read = (d.rd != 0);
      q.write = (d.csr_op == OP_CSRRW) || (d.rs1 != 0);
      csr_req <= q;
      inflight[0].dy.buserr_rd  = {55'b0, st_drain, st_id, st_resp, st_overflow, st_pending};
      inflight[0].dy.busaddr_rd = st_line;
      // From this read on, a write of wkbuserr leaves the status as it was read.
      if (q.write && q.addr == 12'h7C1) st_hold = 1'b1;
      inflight[0].csr_sent = 1'b1;
      csr_pending = 0;
    end

    // LSU replay of a live load, now and then.
    replay_valid <= 1'b0;
    if ($urandom_range(0, 59) == 0) begin
      foreach (inflight[i]) begin
        // Only a live op: the list lags the ROB by the one cycle of the retire trace, so the
        // ops committed in the ending cycle are skipped. The next ones may be committing in
        // the cycle of the request.
        if (inflight[i].f.d.kind == K_LOAD && i >= int'(u_dut.commit_cnt) && $urandom_range(
                0, 1
            ) == 0) begin
          replay_valid <= 1'b1;
          replay_ptr   <= inflight[i].ptr;
          break;
        end
      end
    end

    // Fetch one block when there is room.
    if (fb.size() < 12 && ftq_count < int'(NF) && !killed) begin
      logic [63:0] pc = fetch_pc;
      int idx = ftq_tail;
      ftq_start[idx] <= pc;
      ftq_tail = (ftq_tail + 1) % NF;
      ftq_count++;
      for (int n = 0; n < 16; n++) begin
        fetched_t f;
        logic [63:0] next;
        f.pc = pc;
        f.d = prog.at(pc, model.priv);
        f.ftq_idx = idx;
        f.pred_taken = 1'b0;
        next = pc + (f.d.is_rvc ? 64'd2 : 64'd4);
        if (f.d.kind == K_BRANCH) begin
          f.pred_taken = ($urandom_range(0, 4) == 0) ? !f.d.taken : f.d.taken;
          if (f.pred_taken) next = f.d.target;
        end
        f.last = f.pred_taken || (next[63:5] != pc[63:5]) || (n == 15);
        fb.push_back(f);
        pc = next;
        if (f.last) break;
      end
      fetch_pc = pc;
    end

    // Dispatch the next group: in order, within the free entries; a CSR op alone into an
    // empty ROB, nothing behind it until it has committed.
    begin
      bit serial_live = 1'b0;
      foreach (inflight[i]) if (inflight[i].f.d.kind == K_CSR) serial_live = 1'b1;
      dis_valid <= '0;
      if (!killed && !serial_live && $urandom_range(0, 9) != 0) begin
        wk_uop_t [DW-1:0] u = '0;
        logic [DW-1:0] v = '0;
        for (int k = 0; k < DW; k++) begin
          fetched_t f;
          op_t o;
          if (fb.size() == 0 || avail == 0) break;
          f = fb[0];
          if (f.d.kind == K_CSR && (k != 0 || !rob_empty || inflight.size() != 0)) break;
          void'(fb.pop_front());
          avail--;
          o = '0;
          o.ptr = ptr_plus(tail_next, k);
          o.f = f;
          o.dy = execute(f.d);
          o.dispatched = cycle + 1;
          o.needs_cpl = f.d.kind inside {K_ALU, K_LOAD, K_STORE, K_BRANCH, K_SFENCE};
          o.port = (f.d.kind == K_BRANCH) ?
              2 : (f.d.kind == K_ALU) ? $urandom_range(0, 1) : 3 + $urandom_range(0, 1);
          o.due = cycle + 2 +
              (($urandom_range(0, 19) == 0) ? $urandom_range(10, 40) : $urandom_range(0, 6));
          o.mispredict = (f.d.kind == K_BRANCH) && (f.pred_taken != o.dy.taken);
          u[k] = make_uop(f, o.ptr);
          v[k] = 1'b1;
          group.push_back(o);
          if (f.d.kind == K_CSR) break;
        end
        dis_valid <= v;
        dis_uop   <= u;
      end else begin
        dis_valid <= '0;
      end
    end

    // D-cache clean for fence.i.
    dclean_done <= 1'b0;
    if (dclean_req) begin
      if (dclean_wait < 0) dclean_wait = $urandom_range(0, 15);
      else if (dclean_wait == 0) begin
        dclean_done <= 1'b1;
        dclean_wait = -1;
      end else dclean_wait--;
    end

    // Interrupt lines: rare changes, each held for a while; the machine external line wakes a
    // waiting wfi.
    wfi_cycles = wfi_idle ? wfi_cycles + 1 : 0;
    for (int l = 0; l < 4; l++) begin
      bit change = (cycle - line_change[l] > 64) && ($urandom_range(0, 399) == 0);
      if (l == 0 && wfi_cycles > 40 && !line_val[0]) begin
        change = 1'b1;
        n_wfi_wake++;
      end
      if (change) begin
        line_val[l] = !line_val[l];
        line_change[l] = cycle;
        if (line_val[l]) line_rise[l] = cycle;
      end
      if (line_val[l]) line_high[l] = cycle;
    end
    irq_m_ext <= line_val[0];
    irq_s_ext <= line_val[1];
    irq_m_timer <= line_val[2];
    irq_m_soft <= line_val[3];

    sq_empty <= (committed_stores == 0);
    events <= wk_events_t'({$urandom()});
    occ <= wk_evt_count_t'($urandom());
    time_v <= 64'(cycle);
  endtask

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  // The program starts by enabling the machine external interrupt.
  function automatic op_desc_t boot_op();
    op_desc_t d = '0;
    d.kind = K_CSR;
    d.csr_op = OP_CSRRS;
    d.csr_addr = 12'h304;
    d.rs1 = 5'd1;
    d.insn = {12'h304, 5'd1, 3'd2, 5'd0, 7'h73};
    return d;
  endfunction

  initial begin
    longint cycles = 200000;
    void'($value$plusargs("cycles=%d", cycles));
    prog = new();
    prog.mem[BootPc] = boot_op();
    prog.pinned = BootPc;
    model = new(HartId);
    model.pmp_n = wk_cfg_pkg::PMP_REGIONS;
    cycle = 0;
    errors = 0;
    line_val = '0;
    for (int l = 0; l < 4; l++) begin
      line_rise[l]   = 0;
      line_high[l]   = -1000;
      line_change[l] = 0;
    end
    {irq_m_ext, irq_s_ext, irq_m_timer, irq_m_soft} = '0;
    sq_empty = 1'b1;
    events = '0;
    occ = '0;
    time_v = '0;
    env_reset();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    for (longint c = 0; c < cycles; c++) begin
      @(posedge clk);
      cycle++;
      // Reset under traffic in the middle of the run.
      if (c == cycles / 2) begin
        rst_n = 1'b0;
        env_reset();
        repeat (3) @(posedge clk);
        rst_n = 1'b1;
        continue;
      end
      env_cycle();
    end
    $display("tb_csr (%s): %0d cycles, %0d retired, %0d traps (%0d interrupts, %0d to S),",
             wk_cfg_pkg::CFG_NAME, cycle, model.n_retired, model.n_traps, model.n_irqs,
             model.n_deleg);
    $display("  %0d CSR ops (%0d illegal), %0d xret, %0d flushes, %0d mispredicts, %0d replays,",
             model.n_csr, model.n_illegal_csr, model.n_xret, n_flush, n_mispredict, n_replay);
    $display("  %0d fence.i, %0d wfi wakes, %0d replays at a complete head op, %0d errors",
             n_fence_i, n_wfi_wake, n_replay_race, errors);
    $display("  %0d bus errors reported, %0d store-drain errors, %0d bus-error status writes,",
             n_buserr, n_drain_err, n_buserr_clear);
    $display("  %0d cycles with errors between a status write's read and its write", n_buserr_late);
    for (int i = 0; i < 16; i++) begin
      $display("  %-10s retired %0d, trapped %0d", kind_e'(i), n_ret_kind[i], n_trap_kind[i]);
    end
    $display("  records by privilege: U %0d, S %0d, M %0d", n_priv[0], n_priv[1], n_priv[3]);
    $display("  illegal CSR: absent %0d, privilege %0d, read-only %0d, mcounteren %0d,",
             model.cov_absent, model.cov_priv, model.cov_ro_write, model.cov_ctr_m);
    $display("  scounteren %0d, satp TVM %0d; mret %0d, sret TSR %0d, wfi TW %0d, wfi U %0d,",
             model.cov_ctr_s, model.cov_satp_tvm, model.cov_mret, model.cov_sret_tsr,
             model.cov_wfi_tw, model.cov_wfi_u);
    $display("  sfence.vma TVM %0d, vectored interrupts %0d", model.cov_sfence_tvm,
             model.cov_vectored);
    if (model.n_retired < cycles / 10 || model.n_irqs == 0 || model.n_deleg == 0
        || model.n_illegal_csr == 0 || model.n_xret == 0 || n_replay == 0 || n_fence_i == 0
        || n_mispredict == 0 || n_replay_race == 0 || n_buserr_clear == 0
        || n_drain_err == 0 || n_buserr_late < 20) begin
      $fatal(1, "tb_csr: FAIL: too little progress or coverage");
    end
    if (model.coverage_hole() != "") begin
      $fatal(1, "tb_csr: FAIL: not exercised: %s", model.coverage_hole());
    end
    if (errors != 0) $fatal(1, "tb_csr: FAIL");
    $display("tb_csr: PASS");
    $finish;
  end

endmodule
