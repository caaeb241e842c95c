// wk_isu_pkg: types and functions shared by the issue unit and the execution pipelines.
// Wakeup buses with their load-shadow vectors, source-operand tags, the branch-resolution kill
// and mask-clear rules, the result-bus bypass select and the issue-queue payload conversion.
// doc/isu.rst gives the rules these implement; nothing here has state.
package wk_isu_pkg;

  import wk_pkg::*;

  // Load-shadow vector: bit 0 marks a dependence on the load whose resolution is in this
  // cycle, bit 1 on the load resolving in the next cycle. Holders shift it by one each cycle.
  localparam int unsigned SHADOW_W = 2;
  typedef logic [SHADOW_W-1:0] wk_shadow_t;

  // Wakeup buses, in this order on every wakeup input of the queues and the busy table.
  localparam int unsigned WAKE_N = 6;
  localparam int unsigned WAKE_P0 = 0;  // port 0 RR stage: ALU0 and CSR
  localparam int unsigned WAKE_P1 = 1;  // port 1: ALU1 RR stage, multiplier tracker, divider
  localparam int unsigned WAKE_P2 = 2;  // port 2 RR stage: branch unit links, auipc
  localparam int unsigned WAKE_LD = 3;  // load tracker M2: speculative load wakeup
  localparam int unsigned WAKE_LSU = 4;  // LSU: late loads, LR, SC, AMOs
  localparam int unsigned WAKE_FPU = 5;  // FPU

  // Result buses (wk_wb_t), in the order of doc/interfaces.rst.
  localparam int unsigned BUS_N = 5;
  localparam int unsigned BUS_LSU = 3;
  localparam int unsigned BUS_FPU = 4;

  // Source operands per issue-queue entry: rs1, rs2, rs3.
  localparam int unsigned OPS_MAX = 3;

  // Execution classes as a bit mask (bit n is wk_fu_e value n).
  localparam int unsigned FU_N = 16;
  typedef logic [FU_N-1:0] wk_fu_mask_t;

  // A source operand: register file and physical register. Integer register 0 is the tag of
  // every unused or x0 source; no wakeup ever names it.
  typedef struct packed {
    logic     fp;
    wk_preg_t preg;
  } wk_isu_tag_t;

  // A wakeup bus: pdst is on a result bus two cycles from now.
  typedef struct packed {
    logic       valid;
    logic       fp;
    wk_preg_t   pdst;
    wk_shadow_t shadow;
  } wk_isu_wakeup_t;

  // The functions below read a few fields of the structs they take; the others are unused by
  // design, so Verilator's unused-bits warning is waived for them.
  /* verilator lint_off UNUSEDSIGNAL */

  // The op holding br_mask is killed by this resolution.
  function automatic logic br_kill(wk_br_mask_t mask, wk_br_update_t upd);
    return upd.valid && upd.mispredict && mask[upd.br_tag];
  endfunction

  // The op is killed by this resolution or this flush.
  function automatic logic op_kill(wk_br_mask_t mask, wk_br_update_t upd, logic flush);
    return flush || br_kill(mask, upd);
  endfunction

  // br_mask after this resolution: its checkpoint is no longer unresolved.
  function automatic wk_br_mask_t br_mask_clear(wk_br_mask_t mask, wk_br_update_t upd);
    wk_br_mask_t cleared;
    cleared = mask;
    if (upd.valid) cleared[upd.br_tag] = 1'b0;
    return cleared;
  endfunction

  // Result bus b carries the register named by tag in this cycle.
  function automatic logic wb_match(wk_wb_t wb, wk_isu_tag_t tag);
    return wb.valid && (wb.fp == tag.fp) && (wb.pdst == tag.preg);
  endfunction

  // Bypass: the value of a matching result bus replaces the register-file value. At most one
  // bus carries a register in a cycle, so the select is an AND-OR multiplexer.
  function automatic wk_xlen_t bypass(wk_xlen_t value, wk_isu_tag_t tag, wk_wb_t [BUS_N-1:0] wb);
    wk_xlen_t result;
    logic     any;
    result = '0;
    any = 1'b0;
    for (int unsigned b = 0; b < BUS_N; b++) begin
      if (wb_match(wb[b], tag)) begin
        result = result | wb[b].data;
        any = 1'b1;
      end
    end
    return any ? result : value;
  endfunction

  // The CSR access writes: CSRRW always, CSRRS/CSRRC when the rs1 field (or zimm) is not zero.
  function automatic logic csr_writes(wk_uop_t uop);
    logic [4:0] field;
    field = uop.csr_imm ? uop.imm[16:12] : uop.lrs1;
    return (uop.op == OP_CSRRW) || (field != 5'd0);
  endfunction

  // The issue-queue payload of a dispatched micro-op.
  function automatic wk_exec_uop_t exec_uop(wk_uop_t uop);
    wk_exec_uop_t e;
    e.op = uop.op;
    e.fu = uop.fu;
    e.word = uop.word;
    e.mem_size = uop.mem_size;
    e.mem_aq = uop.mem_aq;
    e.mem_rl = uop.mem_rl;
    e.csr_imm = uop.csr_imm;
    e.csr_write = csr_writes(uop);
    e.fcvt_unsigned = uop.fcvt_unsigned;
    e.fp_dbl = uop.fp_dbl;
    e.rm = uop.rm;
    e.imm = uop.imm;
    e.rs2_used = uop.rs2_used;
    e.rd_we = uop.rd_we;
    e.rd_fp = uop.rd_fp;
    e.pdst = uop.pdst;
    e.br_alloc = uop.br_alloc;
    e.br_tag = uop.br_tag;
    e.br_mask = uop.br_mask;
    e.rob_ptr = uop.rob_ptr;
    e.lq_ptr = uop.lq_ptr;
    e.sq_ptr = uop.sq_ptr;
    e.ftq_idx = uop.ftq_idx;
    e.pc_off = uop.pc_off;
    e.is_rvc = uop.is_rvc;
    e.pred_taken = uop.pred_taken;
    e.br_type = uop.br_type;
    return e;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Ops of the memory queue whose data operand issues apart from the address: those that
  // take an SQ entry. Their rs2 goes to the LSU as wk_std_t.
  function automatic logic is_split_op(wk_op_e op);
    return (op == OP_STORE) || (op == OP_SC) || ((op >= OP_AMOSWAP) && (op <= OP_AMOMAXU));
  endfunction

  // Loads whose dependents the isu wakes speculatively (for a hit).
  function automatic logic is_spec_load(wk_op_e op);
    return (op == OP_LOAD) || (op == OP_LOADU);
  endfunction

endpackage
