// wk_exu_sva: checker bound into wk_exu.
// At most one source of result bus 1 per cycle; each port receives only the classes it takes;
// no divide while the divider is busy; the divider's grant only while it asks, its wakeup one
// cycle and its result two cycles after the grant; no completion of an op killed in its own
// cycle; a resolution only for an op with br_alloc; every jal predicted taken to its target; an
// op predicted taken is the predicted branch of its FTQ block (the FTQ read at RR agrees).
module wk_exu_sva
  import wk_pkg::*;
  import wk_isu_pkg::*;
  import wk_exu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input wk_exec_req_t   [2:0] isu_exu_req_i,
    input logic                 alu1_valid,
    input wk_exu_result_t       mul_res,
    input wk_exu_result_t       div_res,
    input logic                 exu_isu_div_busy_o,
    input logic                 exu_isu_div_req_o,
    input logic                 isu_exu_div_gnt_i,
    input wk_wakeup_t           exu_isu_div_wakeup_o,
    input wk_complete_t   [2:0] exu_rob_complete_o,
    input wk_br_mask_t    [2:0] w_mask_q,
    input wk_br_update_t        br_update_q,
    input logic                 flush,
    input logic                 jal_mispredict,
    input logic                 isu_exu_bru_rr_valid_i,
    input logic                 ftq_exu_rd_pred_taken_i,
    input wk_fetch_off_t        ftq_exu_rd_br_off_i
);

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

  wk_exec_req_t req0, req1, req2;
  assign req0 = isu_exu_req_i[0];
  assign req1 = isu_exu_req_i[1];
  assign req2 = isu_exu_req_i[2];

  a_bus1_one_source :
  assert property ($onehot0({alu1_valid, mul_res.valid, div_res.valid}));

  a_port0_class :
  assert property (req0.valid |-> (req0.uop.fu == FU_ALU) || (req0.uop.fu == FU_CSR));
  a_port1_class :
  assert property (req1.valid |->
                   (req1.uop.fu == FU_ALU) || (req1.uop.fu == FU_MUL) || (req1.uop.fu == FU_DIV));
  a_port2_class :
  assert property (req2.valid |-> req2.uop.fu == FU_BRU);

  a_div_not_busy :
  assert property (req1.valid && (req1.uop.fu == FU_DIV) |-> !exu_isu_div_busy_o);

  a_div_gnt_requested :
  assert property (isu_exu_div_gnt_i |-> exu_isu_div_req_o);
  a_div_req_drops :
  assert property (isu_exu_div_gnt_i |=> !exu_isu_div_req_o);
  a_div_wakeup_timing :
  assert property (exu_isu_div_wakeup_o.valid |-> $past(isu_exu_div_gnt_i));
  a_div_result_timing :
  assert property (div_res.valid |-> $past(isu_exu_div_gnt_i, 2));

  for (genvar p = 0; p < 3; p++) begin : g_port
    a_complete_not_killed :
    assert property (exu_rob_complete_o[p].valid |-> !op_kill(w_mask_q[p], br_update_q, flush));
  end

  a_resolution_checkpoint :
  assert property (br_update_q.valid |-> $past(req2.valid && req2.uop.br_alloc));

  a_jal_predicted :
  assert property (!jal_mispredict);

  // The FTQ's prediction of the RR op's block, as the branch unit sees it in EX1: an op that
  // fetch marked predicted taken ends its block there, so the target the unit checks against
  // is that op's own.
  logic          ftq_taken_q;
  wk_fetch_off_t ftq_br_off_q;
  always_ff @(posedge clk_i) begin
    if (isu_exu_bru_rr_valid_i) begin
      ftq_taken_q  <= ftq_exu_rd_pred_taken_i;
      ftq_br_off_q <= ftq_exu_rd_br_off_i;
    end
  end

  a_pred_taken_is_block_branch :
  assert property (req2.valid && req2.uop.pred_taken |->
                   ftq_taken_q && (ftq_br_off_q == req2.uop.pc_off));

endmodule
