// lsu_smoke_core: the rest of the core around the LSU in its bring-up test: dispatch (LQ/SQ
// allocation by the LSU's tails and free counts), the memory and store-data issue ports (random
// order and delays), branch resolution with random mispredicts, a ROB that commits in order,
// traps on faults and takes random interrupt flushes, and the reference model: a flat byte
// memory updated by committed stores in program order. Every load is checked at commit against
// it, every bus 3 write against its announcement (load_spec hit or wakeup), every completion
// for exactly-once and its fields. It measures the load-to-use of first-pass hits. At random
// times it requests a quiesce clean (no dispatch and no store commit while it is pending) and
// checks the line memory against the reference at its done pulse; at the end, after the
// fence.i clean (sometimes together with a quiesce clean), the line and device memories.
module lsu_smoke_core
  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_lsu_pkg::*;
  import lsu_smoke_pkg::*;
#(
    parameter int unsigned N_OPS = 20000
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic          [    DECODE_W-1:0] dis_lsu_valid_o,
    output wk_uop_t       [    DECODE_W-1:0] dis_lsu_uop_o,
    input  wk_lq_ptr_t                       lsu_dis_lq_tail_i,
    input  wk_sq_ptr_t                       lsu_dis_sq_tail_i,
    input  logic          [    LQ_CNT_W-1:0] lsu_dis_lq_free_i,
    input  logic          [    SQ_CNT_W-1:0] lsu_dis_sq_free_i,
    output wk_exec_req_t                     isu_lsu_req_o,
    output wk_std_t                          isu_lsu_std_o,
    input  wk_wb_t                           lsu_isu_wb_i,
    input  wk_load_spec_t                    lsu_isu_load_spec_i,
    input  wk_wakeup_t                       lsu_isu_wakeup_i,
    input  wk_complete_t  [             1:0] lsu_rob_complete_i,
    output logic          [COMMIT_CNT_W-1:0] rob_lsu_commit_loads_o,
    output logic          [COMMIT_CNT_W-1:0] rob_lsu_commit_stores_o,
    output wk_rob_ptr_t                      rob_lsu_head_o,
    output logic                             rob_lsu_head_valid_o,
    input  logic                             lsu_rob_sq_empty_i,
    output logic                             rob_lsu_dclean_req_o,
    input  logic                             lsu_rob_dclean_done_i,
    output logic                             pmu_lsu_dclean_req_o,
    input  logic                             lsu_pmu_dclean_done_i,
    input  logic                             lsu_rob_replay_valid_i,
    input  wk_rob_ptr_t                      lsu_rob_replay_ptr_i,
    output wk_br_update_t                    exu_br_update_o,
    output wk_flush_t                        rob_flush_o,
    output wk_csr_state_t                    csr_lsu_state_o,
    input  logic                             lsu_pmu_busy_i,
    input  int unsigned                      n_dev_i,
    output logic                             done_o,
    output int unsigned                      errors_o
);

  typedef enum int {
    K_LOAD,
    K_STORE,
    K_LR,
    K_SC,
    K_AMO,
    K_BR,
    K_FENCE,
    K_SFENCE
  } kind_e;

  typedef struct {
    kind_e           kind;
    wk_op_e          op;
    int unsigned     size;
    bit              fp;
    bit              rd_we;
    longint unsigned addr;
    longint unsigned wdata;
    int              imm;
    wk_rob_ptr_t     rob;
    wk_lq_ptr_t      lq;
    wk_sq_ptr_t      sq;
    wk_preg_t        pdst;
    wk_br_mask_t     mask;
    int              br_tag;
    bit              br_mispredict;
    longint          resolve_at;
    bit              exp_exc;
    wk_exc_cause_e   exp_cause;
    longint          issue_at;
    bit              issued;
    longint          std_at;
    bit              std_sent;
    longint          m1_cycle;
    bit              completed;
    wk_complete_t    cpl;
    bit              wb_seen;
    longint unsigned wb_data;
    bit              dev;
    bit              replay;         // named by an ordering-replay request: flushed at the head
    int unsigned     pc_low;
    int unsigned     uid;
  } op_t;

  typedef struct {
    longint      due;
    int unsigned uid;
  } expect_t;

  localparam int unsigned RobN = ROB_ENTRIES;

  op_t             rob                                                               [RobN];
  wk_rob_ptr_t     rob_head;
  wk_rob_ptr_t     rob_tail;
  int unsigned     rob_cnt;
  wk_lq_ptr_t      lq_head;
  wk_lq_ptr_t      lq_tail;
  wk_sq_ptr_t      sq_commit;
  wk_sq_ptr_t      sq_tail;
  wk_br_mask_t     tags_busy;
  wk_br_mask_t     tags_freed;  // freed in this cycle: allocatable from the next one
  wk_br_mask_t     cur_mask;  // unresolved branches, for new ops
  longint          cycle;
  int unsigned     generated;
  bit              serial_wait;  // a serializing op is in the ROB
  longint          last_commit;
  int unsigned     errors;
  int unsigned     n_commits;
  int unsigned     n_loads;
  int unsigned     n_stores;
  int unsigned     n_exc;
  int unsigned     n_mispredicts;
  int unsigned     n_flushes;
  int unsigned     n_order_req;  // ordering-replay requests
  int unsigned     n_order_flush;  // replay flushes at the head
  bit              lwp_enable;  // wkctrl.LOAD_WAIT, toggled in phases
  int unsigned     n_fwd_candidates;
  int unsigned     exp_dev;
  int              l2u_min;
  int unsigned     l2u_count;
  bit              resv_valid;
  longint unsigned resv_addr;  // the last LR's address: an SC succeeds there only
  bit              lr_seen;  // an LR has committed (resv_addr stays)
  bit              resv_trapped;  // a trap came since the LR, reservation valid
  bit              ending;
  int unsigned     burst_left;  // ops left in a store/load burst to one double word
  longint unsigned burst_dw;
  bit              cleaning;
  // Quiesce clean of the power controller: while it is pending the model dispatches nothing and
  // commits no store, SC or AMO, so at its done pulse the line memory must equal the reference.
  bit              pmu_pending;
  bit              pmu_at_end;  // requested with the final fence.i clean
  int unsigned     n_pmu_cleans;
  longint          kill_cycle_of                                                     [RobN];
  // Expected bus 3 writes by register (fp in bit 10): due cycle and op
  expect_t         wb_expect                                                         [int];
  int unsigned     next_uid;
  int unsigned     n_spec_hits;
  int unsigned     n_sc_ok;
  int unsigned     n_sc_fail;
  int unsigned     n_sc_fail_line;  // failed at another word of the reserved line
  int unsigned     n_resv_trap;  // traps while the reservation was valid
  int unsigned     n_sc_after_trap;  // SC at the LR's address after one (succeeds)
  // Pointer history: the LSU's tails and counts of a cycle reflect the decisions made two
  // edges before its sampling edge
  wk_lq_ptr_t      lq_head_h1;
  wk_lq_ptr_t      lq_head_h2;
  wk_lq_ptr_t      lq_tail_h1;
  wk_lq_ptr_t      lq_tail_h2;
  wk_sq_ptr_t      sq_tail_h1;
  wk_sq_ptr_t      sq_tail_h2;
  int unsigned     n_lq_prev;
  int unsigned     n_sq_prev;
  // Values driven in the current cycle (their effects were applied when decided)
  wk_br_update_t   br_q;
  wk_flush_t       flush_q;

  function automatic int unsigned rob_idx(wk_rob_ptr_t p);
    return int'(p.idx);
  endfunction

  function automatic wk_rob_ptr_t rob_add(wk_rob_ptr_t p, int unsigned k);
    wk_rob_ptr_t r;
    int unsigned s;
    s = int'(p.idx) + k;
    r.wrap = p.wrap;
    if (s >= RobN) begin
      s -= RobN;
      r.wrap = ~p.wrap;
    end
    r.idx = ROB_IDX_W'(s);
    return r;
  endfunction

  function automatic int key_of(bit fp, wk_preg_t p);
    return (fp ? 1024 : 0) + int'(p);
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR lsu_smoke @%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "lsu_smoke: too many errors");
  endtask

  // ---- Reference semantics
  function automatic longint unsigned rd_bytes(longint unsigned a, int unsigned n, bit dev);
    longint unsigned v;
    v = 0;
    for (int unsigned b = 0; b < n; b++)
    v |= longint'(dev ? ref_dev_rd(a + b) : ref_rd(a + b)) << (8 * b);
    return v;
  endfunction

  function automatic void wr_bytes(longint unsigned a, int unsigned n, longint unsigned v, bit dev);
    for (int unsigned b = 0; b < n; b++) begin
      if (dev) ref_dev_mem[a+b] = v[8*b+:8];
      else ref_mem[a+b] = v[8*b+:8];
    end
  endfunction

  function automatic longint unsigned extend(longint unsigned v, int unsigned n, bit zext, bit fp);
    case (n)
      1: return zext ? {56'd0, v[7:0]} : {{56{v[7]}}, v[7:0]};
      2: return zext ? {48'd0, v[15:0]} : {{48{v[15]}}, v[15:0]};
      4: return fp ? {32'hFFFF_FFFF, v[31:0]} : zext ? {32'd0, v[31:0]} : {{32{v[31]}}, v[31:0]};
      default: return v;
    endcase
  endfunction

  function automatic longint unsigned amo_calc(wk_op_e op, longint unsigned a, longint unsigned b,
                                               int unsigned n);
    longint signed   sa;
    longint signed   sb;
    longint unsigned ua;
    longint unsigned ub;
    longint unsigned r;
    if (n == 4) begin
      sa = longint'({{32{a[31]}}, a[31:0]});
      sb = longint'({{32{b[31]}}, b[31:0]});
      ua = {32'd0, a[31:0]};
      ub = {32'd0, b[31:0]};
    end else begin
      sa = longint'(a);
      sb = longint'(b);
      ua = a;
      ub = b;
    end
    case (op)
      OP_AMOSWAP: r = b;
      OP_AMOADD: r = a + b;
      OP_AMOXOR: r = a ^ b;
      OP_AMOAND: r = a & b;
      OP_AMOOR: r = a | b;
      OP_AMOMIN: r = (sa < sb) ? a : b;
      OP_AMOMAX: r = (sa < sb) ? b : a;
      OP_AMOMINU: r = (ua < ub) ? a : b;
      default: r = (ua < ub) ? b : a;  // OP_AMOMAXU
    endcase
    return r;
  endfunction

  // ---- Operand generation
  function automatic longint unsigned pick_addr(int unsigned n);
    longint unsigned a;
    int unsigned r;
    r = $urandom_range(199, 0);
    if (r < 120) begin
      // a few sets, many tags: forwarding, conflicts, evictions
      a = MemBase + 64'(($urandom_range(5, 0)) * 32'h2000) + 64'(($urandom_range(3, 0)) * 64) +
          64'(($urandom_range(7, 0)) * 8);
    end else if (r < 184) begin
      a = MemBase + 64'(($urandom_range(32'hFFFF, 0)) & 32'hFFF8);
    end else if (r < 188) begin
      a = ErrBase + 64'(($urandom_range(32'h3FF, 0)) & 32'h3F8);
    end else if (r < 191) begin
      a = PartErrLine + 64'(($urandom_range(7, 0)) * 8);
    end else if (r < 199) begin
      a = DevBase + 64'(($urandom_range(31, 0)) * 8);
    end else begin
      a = 64'h0100_0000_8000_0000 + 64'(($urandom_range(255, 0)) * 8);  // VA fault
    end
    // offset within the double word, aligned to the size, sometimes misaligned
    if ($urandom_range(199, 0) < 2) a += 64'($urandom_range(7, 1));
    else a += 64'(($urandom_range(7, 0)) & ~(n - 1) & 7);
    return a;
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Expected exception of a memory op
  function automatic void expect_exc(ref op_t o);
    bit ldc;
    bit va_fault;
    bit misal;
    ldc = (o.kind == K_LOAD) || (o.kind == K_LR);
    misal = (o.addr & 64'(o.size - 1)) != 0;
    va_fault = (o.addr >> 56) != 0;
    o.dev = is_dev(o.addr);
    o.exp_exc = 1'b0;
    o.exp_cause = EXC_LOAD_ACCESS;
    if (misal) begin
      o.exp_exc   = 1'b1;
      o.exp_cause = ldc ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
    end else if (va_fault || (o.dev && o.kind inside {K_LR, K_SC, K_AMO})) begin
      o.exp_exc   = 1'b1;
      o.exp_cause = ldc ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end else if (o.dev && in_dev_err(o.addr)) begin
      o.exp_exc   = 1'b1;
      o.exp_cause = ldc ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end else if (!o.dev && o.kind != K_SC) begin
      if (in_err(
              o.addr
          ) || ((o.kind == K_STORE || o.kind == K_AMO) && ((o.addr & ~64'h3F) == PartErrLine)) ||
              (ldc && in_part_err_beat(
              o.addr
          ))) begin
        o.exp_exc   = 1'b1;
        o.exp_cause = ldc ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      end
    end
  endfunction

  function automatic op_t gen_op(bit serial_ok);
    op_t o;
    int unsigned r;
    o = '{kind: K_LOAD, op: OP_NOP, exp_cause: EXC_LOAD_ACCESS, cpl: '0, default: 0};
    o.kind = K_LOAD;
    // a few static PCs, so the load-wait predictor is trained and hit
    o.pc_low = 37 * $urandom_range(15, 0);
    // A burst: more byte stores into one double word than the SQ holds, each followed by a
    // double-word load over them (a partial overlap: the load waits until the youngest of them
    // has left the SQ), so that the SQ fills while the ROB head load waits.
    if (burst_left == 0 && $urandom_range(299, 0) == 0) begin
      burst_left = 2 * (SQ_ENTRIES + 2);
      burst_dw = MemBase + 64'(($urandom_range(5, 0)) * 32'h2000) +
          64'(($urandom_range(3, 0)) * 64) + 64'(($urandom_range(7, 0)) * 8);
    end
    if (burst_left != 0) begin
      burst_left--;
      o.kind  = burst_left[0] ? K_STORE : K_LOAD;
      o.op    = burst_left[0] ? OP_STORE : OP_LOAD;
      o.size  = burst_left[0] ? 1 : 8;
      o.addr  = burst_left[0] ? burst_dw + 64'($urandom_range(7, 0)) : burst_dw;
      o.rd_we = 1'b1;
      o.wdata = rand64();
      o.imm   = int'($urandom_range(4095, 0)) - 2048;
      expect_exc(o);
      return o;
    end
    r = $urandom_range(99, 0);
    // right after an LR has committed the ROB is empty: often an SC follows at once
    if (serial_ok && (resv_valid || resv_trapped) && $urandom_range(1, 0) == 0) o.kind = K_SC;
    else if (serial_ok && r < 12)
      o.kind = ($urandom_range(2, 0) == 0) ? K_LR : ($urandom_range(1, 0) == 0) ? K_SC : K_AMO;
    else if (r < 50) o.kind = K_LOAD;
    else if (r < 84) o.kind = K_STORE;
    else if (r < 95) o.kind = K_BR;
    else if (r < 98) o.kind = K_FENCE;
    else o.kind = K_SFENCE;
    o.size = 1 << $urandom_range(3, 0);
    case (o.kind)
      K_LOAD: begin
        o.op = ($urandom_range(3, 0) == 0 && o.size < 8) ? OP_LOADU : OP_LOAD;
        o.fp = (o.op == OP_LOAD) && (o.size >= 4) && ($urandom_range(7, 0) == 0);
        o.rd_we = ($urandom_range(15, 0) != 0);
      end
      K_STORE:  o.op = OP_STORE;
      K_LR: begin
        o.op = OP_LR;
        o.size = $urandom_range(1, 0) ? 8 : 4;
        o.rd_we = 1'b1;
      end
      K_SC: begin
        o.op = OP_SC;
        o.size = $urandom_range(1, 0) ? 8 : 4;
        o.rd_we = 1'b1;
      end
      K_AMO: begin
        o.op = wk_op_e'(int'(OP_AMOSWAP) + $urandom_range(8, 0));
        o.size = $urandom_range(1, 0) ? 8 : 4;
        o.rd_we = 1'b1;
      end
      K_SFENCE: o.op = OP_SFENCE;
      default:  o.op = OP_NOP;
    endcase
    if (o.kind inside {K_LOAD, K_STORE, K_LR, K_SC, K_AMO}) begin
      o.addr = pick_addr(o.size);
      // LR/SC pairs: an SC goes to the reserved address half the time (it succeeds there
      // only) and to another word of the reserved line a quarter of the time (it fails)
      if (o.kind == K_SC && lr_seen) begin
        r = $urandom_range(3, 0);
        if (r < 2) o.addr = resv_addr;
        else if (r == 2) begin
          o.addr = (resv_addr & ~64'h3F) + 64'(($urandom_range(7, 0)) * 8) +
              64'(($urandom_range(1, 0)) * 4 & ~(o.size - 1) & 7);
        end
      end
      o.wdata = rand64();
      o.imm   = (o.kind inside {K_LR, K_SC, K_AMO}) ? 0 : int'($urandom_range(4095, 0)) - 2048;
      expect_exc(o);
    end
    return o;
  endfunction

  // An SC needs its line only with a valid reservation at its address: then a failing fill of
  // the line is its access fault (decided at the ROB head, where every older op has committed).
  // The misaligned, address and device faults were set when it was generated.
  function automatic void sc_expect_exc(int unsigned i);
    longint unsigned a;
    a = rob[i].addr;
    if (!rob[i].exp_exc && resv_valid && a == resv_addr && (in_err(
            a
        ) || (a & ~64'h3F) == PartErrLine)) begin
      rob[i].exp_exc   = 1'b1;
      rob[i].exp_cause = EXC_STORE_ACCESS;
    end
  endfunction

  // ---- Kill of every entry younger than p (mispredict) or of all (flush)
  function automatic void kill_after(wk_rob_ptr_t p, bit all);
    wk_rob_ptr_t q;
    q = all ? rob_head : rob_add(p, 1);
    while (q != rob_tail) begin
      int unsigned i;
      i = rob_idx(q);
      if (rob[i].kind == K_BR && rob[i].br_tag >= 0 && !rob[i].completed) begin
        tags_busy[rob[i].br_tag]  = 1'b0;
        tags_freed[rob[i].br_tag] = 1'b1;
      end
      kill_cycle_of[i] = cycle;
      q = rob_add(q, 1);
      rob_cnt--;
    end
    rob_tail = all ? rob_head : rob_add(p, 1);
    // unresolved branches left: the mask for new ops
    cur_mask = '0;
    q = rob_head;
    while (q != rob_tail) begin
      if (rob[rob_idx(q)].kind == K_BR && !rob[rob_idx(q)].completed) begin
        cur_mask[rob[rob_idx(q)].br_tag] = 1'b1;
      end
      q = rob_add(q, 1);
    end
  endfunction

  function automatic bit alive_uid(int unsigned uid);
    wk_rob_ptr_t q;
    q = rob_head;
    while (q != rob_tail) begin
      if (rob[rob_idx(q)].uid == uid) return 1'b1;
      q = rob_add(q, 1);
    end
    return 1'b0;
  endfunction

  function automatic bit alive(int unsigned i);
    wk_rob_ptr_t q;
    q = rob_head;
    while (q != rob_tail) begin
      if (rob_idx(q) == i) return 1'b1;
      q = rob_add(q, 1);
    end
    return 1'b0;
  endfunction

  // ---- Commit checks: the exception of the head op (a load may complete without the
  // exception of its address when it forwards from a store that faults first)
  task automatic check_exc(int unsigned i);
    wk_complete_t c;
    c = rob[i].cpl;
    if (c.exc_valid != rob[i].exp_exc
        || (c.exc_valid && (c.exc_cause != rob[i].exp_cause || c.tval != rob[i].addr))) begin
      fail($sformatf(
           "rob %0d %s addr %h: exception %0d cause %0d, expected %0d cause %0d",
           i,
           rob[i].op.name(),
           rob[i].addr,
           c.exc_valid,
           c.exc_cause,
           rob[i].exp_exc,
           rob[i].exp_cause
           ));
    end
  endtask

  task automatic check_commit(int unsigned i);
    op_t o;
    longint unsigned exp;
    o = rob[i];
    if (o.kind inside {K_LOAD, K_STORE, K_LR, K_SC, K_AMO, K_SFENCE}) begin
      if (!o.cpl.valid) fail($sformatf("rob %0d committed without completion", i));
      if (o.cpl.rob_ptr != o.rob) fail($sformatf("rob %0d completion names another op", i));
      check_exc(i);
    end
    case (o.kind)
      K_LOAD, K_LR: begin
        exp = extend(rd_bytes(o.addr, o.size, o.dev), o.size, o.op == OP_LOADU, o.fp);
        if (o.cpl.data != exp) begin
          fail($sformatf(
               "load rob %0d addr %h size %0d: data %h expected %h",
               i,
               o.addr,
               o.size,
               o.cpl.data,
               exp
               ));
        end
        if (o.rd_we && (!o.wb_seen || o.wb_data != exp)) begin
          fail(
              $sformatf(
              "load rob %0d addr %h: bus 3 %0d %h expected %h", i, o.addr, o.wb_seen, o.wb_data, exp
              ));
        end
        if (!o.cpl.mem_valid || o.cpl.mem_we || o.cpl.mem_addr != o.addr) begin
          fail($sformatf("load rob %0d: trace fields", i));
        end
        if (o.kind == K_LR) begin
          resv_valid = 1'b1;
          resv_addr = o.addr;
          lr_seen = 1'b1;
          resv_trapped = 1'b0;
        end
        n_loads++;
      end
      K_STORE: begin
        exp = extend(o.wdata, o.size, 1'b1, 1'b0);
        if (!o.cpl.mem_we || o.cpl.mem_addr != o.addr || o.cpl.mem_wdata != exp) begin
          fail($sformatf(
               "store rob %0d addr %h: trace fields we %0d addr %h data %h exp %h",
               i,
               o.addr,
               o.cpl.mem_we,
               o.cpl.mem_addr,
               o.cpl.mem_wdata,
               exp
               ));
        end
        wr_bytes(o.addr, o.size, o.wdata, o.dev);
        n_stores++;
      end
      K_SC: begin
        bit ok;
        ok = resv_valid && (o.addr == resv_addr);
        if (resv_trapped && resv_valid && o.addr == resv_addr) n_sc_after_trap++;
        resv_trapped = 1'b0;
        if (ok) n_sc_ok++;
        else n_sc_fail++;
        if (resv_valid && !ok && ((o.addr & ~64'h3F) == (resv_addr & ~64'h3F))) n_sc_fail_line++;
        if (o.cpl.data != (ok ? 64'd0 : 64'd1) || o.cpl.mem_we != ok) begin
          fail($sformatf(
               "sc rob %0d addr %h: rd %0d we %0d, expected success %0d",
               i,
               o.addr,
               o.cpl.data,
               o.cpl.mem_we,
               ok
               ));
        end
        if (!o.wb_seen || o.wb_data != o.cpl.data) fail($sformatf("sc rob %0d: bus 3", i));
        if (ok) wr_bytes(o.addr, o.size, o.wdata, 1'b0);
        resv_valid = 1'b0;
      end
      K_AMO: begin
        longint unsigned old;
        longint unsigned nv;
        old = rd_bytes(o.addr, o.size, 1'b0);
        nv  = amo_calc(o.op, old, o.wdata, o.size);
        exp = extend(old, o.size, 1'b0, 1'b0);
        if (o.cpl.data != exp || !o.wb_seen || o.wb_data != exp) begin
          fail($sformatf(
               "amo %s rob %0d addr %h: rd %h expected %h", o.op.name(), i, o.addr, o.cpl.data, exp
               ));
        end
        if (!o.cpl.mem_we || o.cpl.mem_wdata != extend(nv, o.size, 1'b1, 1'b0)) begin
          fail($sformatf("amo rob %0d: written %h expected %h", i, o.cpl.mem_wdata, nv));
        end
        wr_bytes(o.addr, o.size, nv, 1'b0);
      end
      default: ;
    endcase
    if (o.dev) exp_dev++;
  endtask

  // ---- The model, one step per clock edge
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rob_head = '0;
      rob_tail = '0;
      rob_cnt = 0;
      lq_head = '0;
      lq_tail = '0;
      sq_commit = '0;
      sq_tail = '0;
      tags_busy = '0;
      tags_freed = '0;
      cur_mask = '0;
      cycle = 0;
      generated = 0;
      serial_wait = 0;
      last_commit = 0;
      errors = 0;
      n_commits = 0;
      n_loads = 0;
      n_stores = 0;
      n_exc = 0;
      n_mispredicts = 0;
      n_flushes = 0;
      n_order_req = 0;
      n_order_flush = 0;
      lwp_enable = 1'b1;
      exp_dev = 0;
      l2u_min = 1000;
      l2u_count = 0;
      resv_valid = 0;
      lr_seen = 0;
      resv_trapped = 0;
      n_sc_after_trap = 0;
      ending = 0;
      burst_left = 0;
      cleaning = 0;
      pmu_pending = 0;
      pmu_at_end = 0;
      n_pmu_cleans = 0;
      br_q = '0;
      flush_q = '0;
      wb_expect.delete();
      next_uid = 1;
      n_spec_hits = 0;
      n_sc_ok = 0;
      n_sc_fail = 0;
      n_sc_fail_line = 0;
      n_resv_trap = 0;
      lq_head_h1 = '0;
      lq_head_h2 = '0;
      lq_tail_h1 = '0;
      lq_tail_h2 = '0;
      sq_tail_h1 = '0;
      sq_tail_h2 = '0;
      n_lq_prev = 0;
      n_sq_prev = 0;
      for (int i = 0; i < RobN; i++) kill_cycle_of[i] = -1;
      dis_lsu_valid_o <= '0;
      isu_lsu_req_o <= '0;
      isu_lsu_std_o <= '0;
      rob_lsu_commit_loads_o <= '0;
      rob_lsu_commit_stores_o <= '0;
      rob_lsu_head_o <= '0;
      rob_lsu_head_valid_o <= 1'b0;
      rob_lsu_dclean_req_o <= 1'b0;
      pmu_lsu_dclean_req_o <= 1'b0;
      exu_br_update_o <= '0;
      rob_flush_o <= '0;
      csr_lsu_state_o <= '0;
      done_o <= 1'b0;
    end else begin
      int unsigned   n_cl;
      int unsigned   n_cs;
      int unsigned   lq_av;
      int unsigned   sq_av;
      int unsigned   n_lq_d;
      int unsigned   n_sq_d;
      bit            kill_now;
      wk_br_update_t br_d;
      wk_flush_t     flush_d;
      bit            pmu_start;

      // ================= Outputs of the cycle that ends now =================
      // Completions: ignored in a flush cycle and for ops killed in this cycle
      for (int p = 0; p < 2; p++) begin
        wk_complete_t c;
        int unsigned  i;
        c = lsu_rob_complete_i[p];
        if (c.valid) begin
          i = rob_idx(c.rob_ptr);
          if (kill_cycle_of[i] == cycle && !alive(i)) begin
            // the op was killed in this cycle: the ROB ignores it
          end else if (!alive(i) || rob[i].rob != c.rob_ptr) begin
            fail($sformatf("completion on port %0d for a dead op rob %0d", p, i));
          end else if (rob[i].completed) begin
            fail($sformatf("second completion of rob %0d", i));
          end else begin
            rob[i].completed = 1'b1;
            rob[i].cpl = c;
          end
        end
      end
      // Bus 3 writes must be announced: load_spec hit one cycle or a wakeup two cycles before
      if (lsu_isu_wb_i.valid) begin
        int k;
        int unsigned i;
        k = key_of(lsu_isu_wb_i.fp, lsu_isu_wb_i.pdst);
        if (!wb_expect.exists(k) || wb_expect[k].due != cycle) begin
          fail($sformatf(
               "bus 3 write of pdst %0d fp %0d not announced", lsu_isu_wb_i.pdst, lsu_isu_wb_i.fp));
        end else begin
          i = lsu_isu_wb_i.fp ? int'(lsu_isu_wb_i.pdst) : int'(lsu_isu_wb_i.pdst) - 1;
          if (rob[i].uid != wb_expect[k].uid || !alive(i)) begin
            fail($sformatf("bus 3 write of pdst %0d for a dead op", lsu_isu_wb_i.pdst));
          end else begin
            rob[i].wb_seen = 1'b1;
            rob[i].wb_data = lsu_isu_wb_i.data;
          end
          wb_expect.delete(k);
        end
      end
      foreach (wb_expect[k]) begin
        if (wb_expect[k].due < cycle) begin
          if (alive_uid(wb_expect[k].uid)) begin
            fail($sformatf("announced bus 3 write of register key %0d missing", k));
          end
          wb_expect.delete(k);
        end
      end
      if (lsu_isu_load_spec_i.valid) begin
        int unsigned i;
        i = lsu_isu_load_spec_i.fp ? int'(lsu_isu_load_spec_i.pdst)
                                   : int'(lsu_isu_load_spec_i.pdst) - 1;
        if (!(i < RobN) || rob[i].m1_cycle != cycle - 2 || !rob[i].rd_we
            || rob[i].kind != K_LOAD) begin
          fail($sformatf(
               "load_spec for pdst %0d outside its M3 cycle (m1 %0d kind %0d we %0d)",
               lsu_isu_load_spec_i.pdst,
               rob[i].m1_cycle,
               rob[i].kind,
               rob[i].rd_we
               ));
        end else if (lsu_isu_load_spec_i.hit) begin
          expect_t e;
          e.due = cycle + 1;
          e.uid = rob[i].uid;
          wb_expect[key_of(lsu_isu_load_spec_i.fp, lsu_isu_load_spec_i.pdst)] = e;
          // load-to-use of a first-pass hit: M1 to the bus cycle
          n_spec_hits++;
          if (int'(cycle + 1 - rob[i].m1_cycle) < l2u_min)
            l2u_min = int'(cycle + 1 - rob[i].m1_cycle);
          if (cycle + 1 - rob[i].m1_cycle != 3) fail("first-pass hit not three cycles after M1");
          l2u_count++;
        end
      end
      if (lsu_isu_wakeup_i.valid) begin
        expect_t e;
        int unsigned i;
        i = lsu_isu_wakeup_i.fp ? int'(lsu_isu_wakeup_i.pdst) : int'(lsu_isu_wakeup_i.pdst) - 1;
        e.due = cycle + 2;
        e.uid = (i < RobN) ? rob[i].uid : 0;
        // a wakeup may still come in the cycle that kills its op
        if (!(i < RobN) || (!alive(i) && kill_cycle_of[i] != cycle)) begin
          fail("wakeup for a register of no live op");
        end
        wb_expect[key_of(lsu_isu_wakeup_i.fp, lsu_isu_wakeup_i.pdst)] = e;
      end
      // Ordering replay: the named op must be a live load (or die in this cycle); it is flushed
      // with FLUSH_REPLAY when it reaches the head and never commits. A missed violation shows
      // as a wrong committed load value against the reference memory.
      if (lsu_rob_replay_valid_i) begin
        int unsigned i;
        i = rob_idx(lsu_rob_replay_ptr_i);
        if (!alive(i) || rob[i].rob != lsu_rob_replay_ptr_i) begin
          if (kill_cycle_of[i] != cycle) fail($sformatf("ordering replay of a dead op rob %0d", i));
        end else if (rob[i].kind != K_LOAD) begin
          fail($sformatf("ordering replay of a non-load rob %0d", i));
        end else begin
          rob[i].replay = 1'b1;
          n_order_req++;
        end
      end
      // Tails must follow the model's allocation
      if (lsu_dis_lq_tail_i != lq_tail_h2 || lsu_dis_sq_tail_i != sq_tail_h2) begin
        fail($sformatf(
             "LSU tails lq %0d/%0d sq %0d/%0d, model lq %0d/%0d sq %0d/%0d",
             lsu_dis_lq_tail_i.wrap,
             lsu_dis_lq_tail_i.idx,
             lsu_dis_sq_tail_i.wrap,
             lsu_dis_sq_tail_i.idx,
             lq_tail_h2.wrap,
             lq_tail_h2.idx,
             sq_tail_h2.wrap,
             sq_tail_h2.idx
             ));
      end
      if (int'(lsu_dis_lq_free_i) != LQ_ENTRIES - lq_dist(lq_head_h2, lq_tail_h2)) begin
        fail("LQ free count differs from the model");
      end

      cycle++;

      // ================= Inputs of the next cycle =================
      br_d = '0;
      flush_d = '0;
      tags_freed = '0;
      n_cl = 0;
      n_cs = 0;
      kill_now = 0;

      // ---- Quiesce clean: a random request while no atomic is in the ROB, held until done
      pmu_start = ($urandom_range(7999, 0) == 0);
      if (pmu_pending && lsu_pmu_dclean_done_i) begin
        check_clean("quiesce clean");
        pmu_pending = 0;
        n_pmu_cleans++;
        pmu_lsu_dclean_req_o <= 1'b0;
        last_commit = cycle;
      end else if (!pmu_pending && !ending && !cleaning && !serial_wait && pmu_start) begin
        pmu_pending = 1;
        pmu_lsu_dclean_req_o <= 1'b1;
      end

      // ---- Commit, trap, interrupt
      if (cleaning) begin
        rob_lsu_dclean_req_o <= !lsu_rob_dclean_done_i;
        if (lsu_rob_dclean_done_i) begin
          // one clean serves both requesters when they asked in the same cycle
          if (pmu_at_end && pmu_pending) fail("quiesce clean not done with the fence.i clean");
          finish_test();
        end
      end else begin
        for (int s = 0; s < COMMIT_W; s++) begin
          int unsigned i;
          if (rob_cnt == 0) break;
          i = rob_idx(rob_head);
          if (rob[i].replay) begin
            if (s == 0) begin
              flush_d.valid = 1'b1;
              flush_d.kind  = FLUSH_REPLAY;
              n_order_flush++;
            end
            break;
          end
          if (!rob[i].completed && rob[i].kind != K_FENCE) break;
          if (rob[i].kind == K_BR && !rob[i].completed) break;
          if (rob[i].kind == K_SC) sc_expect_exc(i);
          if (rob[i].completed && rob[i].cpl.exc_valid) begin
            if (s == 0) begin
              flush_d.valid = 1'b1;
              flush_d.kind  = FLUSH_TRAP;
              n_exc++;
              check_exc(i);
              // a device access that returned an error was performed
              if (rob[i].dev && in_dev_err(
                      rob[i].addr
                  ) && rob[i].kind inside {K_LOAD, K_STORE} &&
                      rob[i].exp_cause inside {EXC_LOAD_ACCESS, EXC_STORE_ACCESS})
                exp_dev++;
            end
            break;
          end
          if (pmu_pending && rob[i].kind inside {K_STORE, K_SC, K_AMO}) break;
          if (rob[i].kind == K_FENCE) begin
            if (s != 0 || !lsu_rob_sq_empty_i) break;
          end
          // an interrupt before a head op that is not an LSU op
          if (s == 0 && rob[i].kind inside {K_BR, K_FENCE} && $urandom_range(199, 0) == 0) begin
            flush_d.valid = 1'b1;
            flush_d.kind  = FLUSH_TRAP;
            n_flushes++;
            break;
          end
          check_commit(i);
          if (rob[i].kind inside {K_LOAD, K_LR}) n_cl++;
          if (rob[i].kind inside {K_STORE, K_SC, K_AMO}) n_cs++;
          if (rob[i].kind inside {K_LR, K_SC, K_AMO}) serial_wait = 0;
          rob_head = rob_add(rob_head, 1);
          rob_cnt--;
          n_commits++;
          last_commit = cycle;
          if (rob[i].kind == K_FENCE) break;
        end
      end
      lq_head   = lq_ptr_add(lq_head, n_cl);
      sq_commit = sq_ptr_add(sq_commit, n_cs);
      if (flush_d.valid) begin
        // a trap leaves the reservation (as the co-simulation reference, Spike stepped one
        // instruction at a time)
        if (resv_valid && flush_d.kind == FLUSH_TRAP) begin
          n_resv_trap++;
          resv_trapped = 1'b1;
        end
        kill_after(rob_head, 1'b1);
        lq_tail = lq_head;
        sq_tail = sq_commit;
        serial_wait = 0;
        kill_now = 1;
      end

      // ---- Branch resolution (one per cycle, any unresolved branch whose time has come)
      if (!flush_d.valid) begin
        wk_rob_ptr_t q;
        q = rob_head;
        while (q != rob_tail) begin
          int unsigned i;
          i = rob_idx(q);
          if (rob[i].kind == K_BR && !rob[i].completed && rob[i].resolve_at <= cycle) begin
            br_d.valid = 1'b1;
            br_d.mispredict = rob[i].br_mispredict;
            br_d.br_tag = BR_TAG_W'(rob[i].br_tag);
            br_d.rob_ptr = rob[i].rob;
            br_d.lq_ptr = rob[i].lq;
            br_d.sq_ptr = rob[i].sq;
            rob[i].completed = 1'b1;
            tags_busy[rob[i].br_tag] = 1'b0;
            tags_freed[rob[i].br_tag] = 1'b1;
            // clear the bit everywhere
            for (int j = 0; j < RobN; j++) rob[j].mask[rob[i].br_tag] = 1'b0;
            cur_mask[rob[i].br_tag] = 1'b0;
            if (rob[i].br_mispredict) begin
              kill_after(rob[i].rob, 1'b0);
              lq_tail = rob[i].lq;
              sq_tail = rob[i].sq;
              n_mispredicts++;
              kill_now = 1;
            end
            break;
          end
          q = rob_add(q, 1);
        end
      end

      // ---- Dispatch
      dis_lsu_valid_o <= '0;
      lq_av  = int'(lsu_dis_lq_free_i) - n_lq_prev;
      sq_av  = int'(lsu_dis_sq_free_i) - n_sq_prev;
      n_lq_d = 0;
      n_sq_d = 0;
      if (!kill_now && !ending && !cleaning && !pmu_pending) begin
        for (int s = 0; s < DECODE_W; s++) begin
          op_t o;
          bit lq_op;
          bit sq_op;
          int unsigned i;
          if (serial_wait || rob_cnt >= RobN || generated >= N_OPS) break;
          if ($urandom_range(3, 0) == 0) break;  // dispatch bubbles
          o = gen_op(rob_cnt == 0 && s == 0);
          if (o.kind == K_BR && (tags_busy | tags_freed) == '1) break;
          lq_op = o.kind inside {K_LOAD, K_LR};
          sq_op = o.kind inside {K_STORE, K_SC, K_AMO};
          if (lq_op && n_lq_d >= lq_av) break;
          if (sq_op && n_sq_d >= sq_av) break;
          i = rob_idx(rob_tail);
          o.rob = rob_tail;
          o.lq = lq_tail;
          o.sq = sq_tail;
          o.pdst = o.fp ? wk_preg_t'(i) : wk_preg_t'(i + 1);
          o.mask = cur_mask;
          o.br_tag = -1;
          // store addresses tend to issue early, so that younger loads find them
          o.issue_at = cycle + ((o.kind == K_STORE) ? $urandom_range(4, 1) : $urandom_range(12, 1));
          o.std_at = cycle + $urandom_range(20, 1);
          if (o.kind == K_BR) begin
            for (int t = 0; t < BR_CHECKPOINTS; t++) begin
              if (!tags_busy[t] && !tags_freed[t]) begin
                o.br_tag = t;
                break;
              end
            end
            tags_busy[o.br_tag] = 1'b1;
            o.br_mispredict = ($urandom_range(9, 0) == 0);
            o.resolve_at = cycle + $urandom_range(30, 3);
          end
          if (o.kind inside {K_FENCE}) o.completed = 1'b1;
          kill_cycle_of[i] = -1;
          o.uid = next_uid++;
          rob[i] = o;
          rob_tail = rob_add(rob_tail, 1);
          rob_cnt++;
          generated++;
          if (o.kind == K_BR) cur_mask[o.br_tag] = 1'b1;
          if (o.kind inside {K_LR, K_SC, K_AMO}) serial_wait = 1;
          if (lq_op || sq_op) begin
            wk_uop_t u;
            u = '0;
            u.op = o.op;
            u.fu = FU_LSU;
            u.iq = IQ_MEM;
            u.mem_size = 2'($clog2(o.size));
            u.imm = o.imm;
            u.rd_we = o.rd_we;
            u.rd_fp = o.fp;
            u.pdst = o.pdst;
            u.br_mask = o.mask;
            u.rob_ptr = o.rob;
            u.lq_ptr = lq_tail;
            u.sq_ptr = sq_tail;
            u.pc_low = PC_LOW_W'(o.pc_low);
            dis_lsu_valid_o[s] <= 1'b1;
            dis_lsu_uop_o[s]   <= u;
          end
          if (lq_op) begin
            lq_tail = lq_ptr_add(lq_tail, 1);
            n_lq_d++;
          end
          if (sq_op) begin
            sq_tail = sq_ptr_add(sq_tail, 1);
            n_sq_d++;
          end
          if (o.kind inside {K_LR, K_SC, K_AMO}) break;
        end
      end
      n_lq_prev = n_lq_d;
      n_sq_prev = n_sq_d;

      // ---- Issue (memory port) and store data
      isu_lsu_req_o <= '0;
      isu_lsu_std_o <= '0;
      begin
        int cand[$];
        int scand[$];
        wk_rob_ptr_t q;
        cand.delete();
        scand.delete();
        q = rob_head;
        while (q != rob_tail) begin
          int unsigned i;
          i = rob_idx(q);
          if (rob[i].kind inside {K_LOAD, K_STORE, K_LR, K_SC, K_AMO, K_SFENCE}) begin
            if (!rob[i].issued && rob[i].issue_at <= cycle) cand.push_back(i);
            if (rob[i].kind inside {K_STORE, K_SC, K_AMO} && !rob[i].std_sent
                && rob[i].std_at <= cycle)
              scand.push_back(i);
          end
          q = rob_add(q, 1);
        end
        if (cand.size() > 0 && $urandom_range(4, 0) != 0) begin
          int unsigned  i;
          wk_exec_req_t rq;
          i = cand[$urandom_range(cand.size()-1, 0)];
          rq = '0;
          rq.valid = 1'b1;
          rq.uop.op = rob[i].op;
          rq.uop.fu = FU_LSU;
          rq.uop.mem_size = 2'($clog2(rob[i].size));
          rq.uop.imm = rob[i].imm;
          rq.uop.rd_we = rob[i].rd_we;
          rq.uop.rd_fp = rob[i].fp;
          rq.uop.pdst = rob[i].pdst;
          rq.uop.br_mask = rob[i].mask;
          rq.uop.rob_ptr = rob[i].rob;
          rq.uop.lq_ptr = rob[i].lq;
          rq.uop.sq_ptr = rob[i].sq;
          rq.rs1 = rob[i].addr - 64'(longint'(rob[i].imm));
          rob[i].issued = 1'b1;
          rob[i].m1_cycle = cycle;
          if ($test$plusargs("trace"))
            $display("@%0d issue rob %0d %s addr %h", cycle, i, rob[i].op.name(), rob[i].addr);
          isu_lsu_req_o <= rq;
        end
        if (scand.size() > 0 && $urandom_range(3, 0) != 0) begin
          int unsigned i;
          wk_std_t sd;
          i = scand[$urandom_range(scand.size()-1, 0)];
          sd.valid = 1'b1;
          sd.sq_ptr = rob[i].sq;
          sd.br_mask = rob[i].mask;
          sd.data = rob[i].wdata;
          rob[i].std_sent = 1'b1;
          isu_lsu_std_o <= sd;
        end
      end

      // ---- ROB outputs
      rob_lsu_commit_loads_o <= COMMIT_CNT_W'(n_cl);
      rob_lsu_commit_stores_o <= COMMIT_CNT_W'(n_cs);
      rob_lsu_head_o <= rob_head;
      rob_lsu_head_valid_o <= (rob_cnt != 0) && !flush_d.valid;
      exu_br_update_o <= br_d;
      rob_flush_o <= flush_d;
      csr_lsu_state_o.priv <= PRIV_M;
      csr_lsu_state_o.ld_st_priv <= PRIV_M;
      // the load-wait predictor off for about a quarter of the run, in phases
      if (cycle % 4096 == 0) lwp_enable = ($urandom_range(3, 0) != 0);
      csr_lsu_state_o.wkctrl <= '0;
      csr_lsu_state_o.wkctrl[WKCTRL_LOAD_WAIT_BIT] <= lwp_enable;
      lq_head_h2 = lq_head_h1;
      lq_tail_h2 = lq_tail_h1;
      sq_tail_h2 = sq_tail_h1;
      lq_head_h1 = lq_head;
      lq_tail_h1 = lq_tail;
      sq_tail_h1 = sq_tail;

      // ---- End of the test: everything committed, then clean the D-cache
      if (generated >= N_OPS && rob_cnt == 0 && !cleaning) begin
        ending = 1;
        if (!lsu_pmu_busy_i && lsu_rob_sq_empty_i && !pmu_pending) begin
          cleaning = 1;
          rob_lsu_dclean_req_o <= 1'b1;
          if ($urandom_range(1, 0) == 0) begin
            pmu_pending = 1;
            pmu_at_end  = 1;
            pmu_lsu_dclean_req_o <= 1'b1;
          end
        end
      end
      if (cycle - last_commit > 20000) begin
        fail($sformatf(
             "no commit for 20000 cycles (ROB %0d ops, head %0d)", rob_cnt, rob_idx(rob_head)));
        begin
          op_t h;
          h = rob[rob_idx(rob_head)];
          $display("head: %s addr %h size %0d lq %0d sq %0d issued %0d std %0d completed %0d",
                   h.op.name(), h.addr, h.size, h.lq.idx, h.sq.idx, h.issued, h.std_sent,
                   h.completed);
        end
        $root.tb_lsu_smoke.dump_state();
        $fatal(1, "lsu_smoke: hang");
      end
    end
  end

  // After a clean every committed store is in the line memory
  task automatic check_clean(string what);
    int unsigned bad;
    bad = 0;
    foreach (ref_mem[a]) begin
      if (phys_rd(a) != ref_mem[a]) begin
        if (bad < 10) $display("ERROR memory %h: %h expected %h", a, phys_rd(a), ref_mem[a]);
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%0d bytes of memory differ after the %s", bad, what));
  endtask

  task automatic finish_test();
    int unsigned bad_dev;
    check_clean("final clean");
    // the device holds the committed device stores, in program order, and no other store
    bad_dev = 0;
    for (longint unsigned a = DevBase; a < DevBase + DevSize; a++) begin
      if (dev_rd(a) != ref_dev_rd(a)) bad_dev++;
    end
    if (bad_dev != 0) fail($sformatf("%0d device bytes differ from the reference", bad_dev));
    if (n_pmu_cleans == 0) fail("no quiesce clean during the run");
    if (n_dev_i != exp_dev) fail($sformatf("%0d device accesses, expected %0d", n_dev_i, exp_dev));
    if (l2u_count == 0) fail("no first-pass load hit measured");
    if (n_order_req == 0 || n_order_flush == 0) fail("no ordering replay during the run");
    if (n_sc_ok == 0 || n_sc_fail_line == 0 || n_sc_after_trap == 0) begin
      fail($sformatf(
           "SC cases missing: %0d successes, %0d fails in the line, %0d after a trap",
           n_sc_ok,
           n_sc_fail_line,
           n_sc_after_trap
           ));
    end
    $display("lsu_smoke %s: %0d ops, %0d commits (%0d loads, %0d stores), %0d traps,", CFG_NAME,
             generated, n_commits, n_loads, n_stores, n_exc);
    $display("lsu_smoke: %0d interrupt flushes, %0d mispredicts, %0d cycles", n_flushes,
             n_mispredicts, cycle);
    $display("lsu_smoke: %0d ordering-replay requests, %0d replay flushes", n_order_req,
             n_order_flush);
    $display("lsu_smoke: %0d quiesce cleans during the run, %0d with the final clean",
             n_pmu_cleans, pmu_at_end);
    $display("lsu_smoke: SC %0d succeeded, %0d failed (%0d in the reserved line)", n_sc_ok,
             n_sc_fail, n_sc_fail_line);
    $display("lsu_smoke: %0d traps with a valid reservation, %0d SCs at the LR address after one",
             n_resv_trap, n_sc_after_trap);
    $display("lsu_smoke: measured load-to-use on a hit: %0d cycles (%0d hits at that latency)",
             l2u_min, l2u_count);
    done_o <= 1'b1;
  endtask

  assign errors_o = errors;

endmodule
