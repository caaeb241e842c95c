// wk_iq_tb_pkg: models and stimulus of the issue-queue unit test (tb_iq), written from the
// issue-unit section of the microarchitecture and the interface timing rules. A reference
// scheduler per queue, the dispatch readiness and busy table, a model of the rest of the issue
// unit (RR and EX1 stages, load and multiplier trackers, divider, LSU and FPU wakeups, branch
// resolution) and a stimulus generator (registers, checkpoints, op mix, directed programs for
// the throughput figures). One class per included file.
package wk_iq_tb_pkg;

  import wk_pkg::*;
  import wk_cfg_pkg::*;
  import wk_isu_pkg::*;

  // Queues, in the order of the instances in tb_iq
  localparam int unsigned Q_INT = 0;
  localparam int unsigned Q_MEM = 1;
  localparam int unsigned Q_FP = 2;
  localparam int unsigned NQ = 3;
  localparam int unsigned PORTS_MAX = 3;

  localparam int unsigned INT_PORTS = 3;
  localparam int unsigned INT_OPERANDS = 2;
  localparam int unsigned MEM_OPERANDS = 2;
  localparam int unsigned FP_OPERANDS = 3;

  // Operand index of the store-data half
  localparam int unsigned OPD_RS2 = 1;

  function automatic wk_fu_mask_t fu_bit(wk_fu_e fu);
    return wk_fu_mask_t'(1) << fu;
  endfunction

  // Classes per port, as the issue-unit overview lists them
  function automatic wk_fu_mask_t port_classes(int unsigned q, int unsigned p);
    if (q == Q_INT) begin
      if (p == 0) return fu_bit(FU_ALU) | fu_bit(FU_CSR);
      if (p == 1) return fu_bit(FU_ALU) | fu_bit(FU_MUL) | fu_bit(FU_DIV);
      return fu_bit(FU_BRU);
    end
    if (q == Q_MEM) return fu_bit(FU_LSU);
    return fu_bit(FU_FPU) | fu_bit(FU_FDIV);
  endfunction

  // Ops of the memory queue with a data half (those that take an SQ entry)
  function automatic bit takes_sq(wk_op_e op);
    return op inside {OP_STORE, OP_SC, OP_AMOSWAP, OP_AMOADD, OP_AMOXOR, OP_AMOAND, OP_AMOOR,
                      OP_AMOMIN, OP_AMOMAX, OP_AMOMINU, OP_AMOMAXU};
  endfunction

  // Loads whose dependents are woken for a hit
  function automatic bit spec_load(wk_op_e op);
    return op inside {OP_LOAD, OP_LOADU};
  endfunction

  // Inputs of every queue in one cycle, besides dispatch
  typedef struct {
    wk_isu_wakeup_t wake[WAKE_N];
    bit             cancel;                // the load resolution of this cycle cancels
    bit             cancel_fp;             // and names this register
    wk_preg_t       cancel_pdst;
    wk_br_update_t  br;
    bit             flush;
    wk_fu_mask_t    block[NQ][PORTS_MAX];
  } wk_iq_tb_cycle_t;

  // Test phase knobs (percentages unless named otherwise)
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned mode;          // MODE_* below
    int unsigned p_slot;        // a dispatch slot is offered
    int unsigned w_int;         // queue weights
    int unsigned w_mem;
    int unsigned w_fp;
    int unsigned p_recent;      // a source names one of the last registers written
    int unsigned p_hit;         // a load in M3 hits
    int unsigned p_late0;       // a cancelled load's late wakeup comes in its M3 cycle
    int unsigned late_max;      // cycles to an LSU wakeup, 1..late_max
    int unsigned div_min;       // divider cycles before its slot request, div_min..div_max
    int unsigned div_max;
    int unsigned p_resolve;     // a branch past EX1 resolves in a cycle
    int unsigned p_mispredict;  // a resolution mispredicts
    int unsigned pm_flush;      // per mille: a flush in a cycle
    int unsigned pm_block;      // per mille: a class is blocked on a port in a cycle
    int unsigned p_free;        // a written register is released in a cycle
  } wk_iq_tb_phase_t;

  localparam int unsigned MODE_RANDOM = 0;
  localparam int unsigned MODE_INDEP = 1;  // ALU, ALU, auipc without sources
  localparam int unsigned MODE_CHAIN = 2;  // ALU ops, each reading the one before
  localparam int unsigned MODE_BURST = 3;  // a divide, then consumers that fill the queue
  localparam int unsigned MODE_LOADUSE = 4;  // a load, then an ALU op reading it
  localparam int unsigned MODE_IDLE = 5;  // no dispatch (drain)

  `include "wk_iq_tb_op.svh"
  `include "wk_iq_ref_entry.svh"
  `include "wk_iq_ref_queue.svh"
  `include "wk_iq_tb_busy.svh"
  `include "wk_iq_tb_env.svh"
  `include "wk_iq_tb_stim.svh"
  `include "wk_iq_tb_figures.svh"

endpackage
