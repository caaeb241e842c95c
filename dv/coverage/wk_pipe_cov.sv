// wk_pipe_cov: covergroups on the pipeline of wk_core (doc/testplan.rst, pipeline cover points).
// Bound into wk_core by wk_pipe_cov_bind.sv; samples every core clock out of reset. Only reads.
// Cover points: issue mix (integer ports issuing together, memory and FP issue, dividers
// busy), flush kinds (trap, xret, replay, refetch, fence.i, mispredict, decode resteer,
// prediction override), load speculation outcome (hit, or cancel and replay of dependents),
// and the occupancy of the ROB, the integer and memory issue queues, the LQ and the SQ, each
// in bins from empty to full. Collected with Verilator's --coverage-user into the coverage
// data file of the run (+verilator+coverage+file+<file>); `make coverage-top` merges and
// annotates them.
module wk_pipe_cov
  import wk_pkg::*;
#(
    parameter int unsigned RobEntries = 64,
    parameter int unsigned IqIntEntries = 20,
    parameter int unsigned IqMemEntries = 12,
    parameter int unsigned LqEntries = 16,
    parameter int unsigned SqEntries = 12,
    parameter int unsigned RobCntW = 7,
    parameter int unsigned IqIntCntW = 5,
    parameter int unsigned IqMemCntW = 4,
    parameter int unsigned LqCntW = 5,
    parameter int unsigned SqCntW = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // Issue
    input wk_exec_req_t  [          2:0] isu_exu_req_i,
    input wk_exec_req_t                  isu_lsu_req_i,
    input logic                          exu_isu_div_busy_i,
    // Redirects and flushes
    input wk_flush_t                     rob_flush_i,
    input wk_br_update_t                 exu_br_update_i,
    input wk_resteer_t                   ifu_ftq_resteer_i,
    input logic                          ftq_ifu_squash_i,
    // Load speculation
    input wk_load_spec_t                 lsu_isu_load_spec_i,
    // Free entries seen by dispatch
    input logic          [  RobCntW-1:0] rob_dis_free_i,
    input logic          [IqIntCntW-1:0] isu_dis_free_int_i,
    input logic          [IqMemCntW-1:0] isu_dis_free_mem_i,
    input logic          [   LqCntW-1:0] lsu_dis_lq_free_i,
    input logic          [   SqCntW-1:0] lsu_dis_sq_free_i
);

  // Occupancy in fifths of the structure: 0 empty, 1 to 4 partly full, 5 full.
  function automatic int unsigned level(int unsigned used, int unsigned size);
    if (used == 0) return 0;
    if (used >= size) return 5;
    return 1 + (used * 4) / size;
  endfunction

  int unsigned int_issued;
  int unsigned rob_lvl;
  int unsigned iq_int_lvl;
  int unsigned iq_mem_lvl;
  int unsigned lq_lvl;
  int unsigned sq_lvl;

  always_comb begin
    int_issued = 0;
    for (int p = 0; p < 3; p++) int_issued += int'(isu_exu_req_i[p].valid);
    rob_lvl = level(RobEntries - int'(rob_dis_free_i), RobEntries);
    iq_int_lvl = level(IqIntEntries - int'(isu_dis_free_int_i), IqIntEntries);
    iq_mem_lvl = level(IqMemEntries - int'(isu_dis_free_mem_i), IqMemEntries);
    lq_lvl = level(LqEntries - int'(lsu_dis_lq_free_i), LqEntries);
    sq_lvl = level(SqEntries - int'(lsu_dis_sq_free_i), SqEntries);
  end

  covergroup cg_issue @(posedge clk_i iff rst_ni);
    cp_int_ports: coverpoint int_issued {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3};
    }
    cp_port0: coverpoint isu_exu_req_i[0].valid;
    cp_port1: coverpoint isu_exu_req_i[1].valid;
    cp_port2: coverpoint isu_exu_req_i[2].valid;
    cp_mem: coverpoint isu_lsu_req_i.valid;
    cp_div_busy: coverpoint exu_isu_div_busy_i;
    x_int_mem: cross cp_int_ports, cp_mem;
  endgroup

  covergroup cg_flush @(posedge clk_i iff rst_ni);
    cp_kind: coverpoint rob_flush_i.kind iff (rob_flush_i.valid) {
      bins trap = {FLUSH_TRAP};
      bins xret = {FLUSH_XRET};
      bins replay = {FLUSH_REPLAY};
      bins refetch = {FLUSH_REFETCH};
      bins fence_i = {FLUSH_FENCE_I};
    }
    cp_mispredict: coverpoint exu_br_update_i.br_type
        iff (exu_br_update_i.valid && exu_br_update_i.mispredict) {
      bins cond = {BR_COND};
      bins jump = {BR_JUMP};
      bins call = {BR_CALL};
      bins ret = {BR_RET};
      bins ijump = {BR_IJUMP};
      bins icall = {BR_ICALL};
    }
    cp_resteer: coverpoint ifu_ftq_resteer_i.br_type iff (ifu_ftq_resteer_i.valid) {
      bins none = {BR_NONE};
      bins cond = {BR_COND};
      bins jump = {BR_JUMP};
      bins call = {BR_CALL};
      bins other = {BR_RET, BR_IJUMP, BR_ICALL};
    }
    cp_override_squash: coverpoint ftq_ifu_squash_i {bins squash = {1'b1};}
  endgroup

  covergroup cg_load @(posedge clk_i iff rst_ni);
    cp_spec: coverpoint lsu_isu_load_spec_i.hit iff (lsu_isu_load_spec_i.valid) {
      bins hit = {1'b1}; bins cancel = {1'b0};
    }
  endgroup

  covergroup cg_occupancy @(posedge clk_i iff rst_ni);
    cp_rob: coverpoint rob_lvl {bins lvl[] = {[0 : 5]};}
    cp_iq_int: coverpoint iq_int_lvl {bins lvl[] = {[0 : 5]};}
    cp_iq_mem: coverpoint iq_mem_lvl {bins lvl[] = {[0 : 5]};}
    cp_lq: coverpoint lq_lvl {bins lvl[] = {[0 : 5]};}
    cp_sq: coverpoint sq_lvl {bins lvl[] = {[0 : 5]};}
  endgroup

  cg_issue u_cg_issue = new();
  cg_flush u_cg_flush = new();
  cg_load u_cg_load = new();
  cg_occupancy u_cg_occupancy = new();

endmodule
