// wk_ren_tb_pkg: models and stimulus of the rename and dispatch unit test (tb_rename).
// Written from the rename-and-dispatch section of the microarchitecture: a rename reference
// model, a dispatch rule model, a back end (model ROB, issue-queue and LQ/SQ occupancy, branch
// unit) and a random group generator. One class per included file.
package wk_ren_tb_pkg;

  import wk_pkg::*;
  import wk_cfg_pkg::*;

  localparam int unsigned IntFree = INT_PREGS - 32;  // free registers after reset or a flush
  localparam int unsigned FpFree = FP_PREGS - 32;

  // Knobs of one test phase (percentages unless named otherwise)
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned p_group;       // a new group is offered in a cycle without one
    int unsigned p_full_group;  // an offered group has DECODE_W ops
    int unsigned reg_pool;      // architectural registers used, 1..32 (dependency density)
    int unsigned w_alu;         // op kind weights
    int unsigned w_fp;
    int unsigned w_cross;       // moves and conversions between the files
    int unsigned w_load;
    int unsigned w_store;
    int unsigned w_atomic;
    int unsigned w_branch;
    int unsigned w_jalr;
    int unsigned w_jal;
    int unsigned w_serialize;
    int unsigned w_none;
    int unsigned p_issue;       // an op in an issue queue issues in a cycle
    int unsigned max_latency;   // cycles from issue to completion, 1..max
    int unsigned p_commit;      // the ROB commits in a cycle
    int unsigned p_resolve;     // the branch unit resolves a branch in a cycle
    int unsigned p_mispredict;  // a resolution mispredicts
    int unsigned pm_flush;      // per mille: a flush in a cycle
    int unsigned p_squeeze;     // the free counts are reported lower than true in a cycle
    int unsigned p_drain;       // a committed store leaves the SQ in a cycle
    bit          avoid_x0;      // destinations are never x0
  } wk_ren_phase_t;

  // Ring pointer increments, one step at a time (independent of the design's arithmetic)
  function automatic wk_rob_ptr_t rob_inc(wk_rob_ptr_t p, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (int'(p.idx) == ROB_ENTRIES - 1) begin
        p.idx  = '0;
        p.wrap = ~p.wrap;
      end else begin
        p.idx = p.idx + 1'b1;
      end
    end
    return p;
  endfunction

  function automatic wk_lq_ptr_t lq_inc(wk_lq_ptr_t p, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (int'(p.idx) == LQ_ENTRIES - 1) begin
        p.idx  = '0;
        p.wrap = ~p.wrap;
      end else begin
        p.idx = p.idx + 1'b1;
      end
    end
    return p;
  endfunction

  function automatic wk_sq_ptr_t sq_inc(wk_sq_ptr_t p, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (int'(p.idx) == SQ_ENTRIES - 1) begin
        p.idx  = '0;
        p.wrap = ~p.wrap;
      end else begin
        p.idx = p.idx + 1'b1;
      end
    end
    return p;
  endfunction

  // LQ and SQ use as the specification lists them
  function automatic bit spec_takes_lq(wk_op_e op);
    return op inside {OP_LOAD, OP_LOADU, OP_LR};
  endfunction

  function automatic bit spec_takes_sq(wk_op_e op);
    return op inside {OP_STORE, OP_SC, OP_AMOSWAP, OP_AMOADD, OP_AMOXOR, OP_AMOAND, OP_AMOOR,
                      OP_AMOMIN, OP_AMOMAX, OP_AMOMINU, OP_AMOMAXU};
  endfunction

  function automatic bit pct(int unsigned p);
    return $urandom_range(99) < p;
  endfunction

  `include "wk_ren_op.svh"
  `include "wk_ren_ref_model.svh"
  `include "wk_ren_dis_model.svh"
  `include "wk_ren_backend.svh"
  `include "wk_ren_stim.svh"

endpackage
