// wk_dispatch_sva: checker for wk_dispatch, bound to every instance.
// Group rules (valids contiguous, issue-queue and LSU valids subsets of ROB valids by routing),
// resource limits (no more ops than the free counts), nothing dispatched on a kill, the
// serialize rule (alone in slot 0 into an empty ROB, nothing after it until the ROB is empty),
// the ROB pointer of slot 0 at the tail, and that every op of a group is dispatched exactly once
// before dispatch asks for the next group.
module wk_dispatch_sva
  import wk_pkg::*;
#(
    parameter  int unsigned DECODE_W       = wk_cfg_pkg::DECODE_W,
    parameter  int unsigned ROB_ENTRIES    = wk_cfg_pkg::ROB_ENTRIES,
    parameter  int unsigned IQ_INT_ENTRIES = wk_cfg_pkg::IQ_INT_ENTRIES,
    parameter  int unsigned IQ_MEM_ENTRIES = wk_cfg_pkg::IQ_MEM_ENTRIES,
    parameter  int unsigned IQ_FP_ENTRIES  = wk_cfg_pkg::IQ_FP_ENTRIES,
    parameter  int unsigned LQ_ENTRIES     = wk_cfg_pkg::LQ_ENTRIES,
    parameter  int unsigned SQ_ENTRIES     = wk_cfg_pkg::SQ_ENTRIES,
    localparam int unsigned RobCntW        = $clog2(ROB_ENTRIES + 1),
    localparam int unsigned IqIntCntW      = $clog2(IQ_INT_ENTRIES + 1),
    localparam int unsigned IqMemCntW      = $clog2(IQ_MEM_ENTRIES + 1),
    localparam int unsigned IqFpCntW       = $clog2(IQ_FP_ENTRIES + 1),
    localparam int unsigned LqCntW         = $clog2(LQ_ENTRIES + 1),
    localparam int unsigned SqCntW         = $clog2(SQ_ENTRIES + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic          [ DECODE_W-1:0] ren_dis_valid_i,
    input wk_uop_t       [ DECODE_W-1:0] ren_dis_uop_i,
    input logic                          dis_ren_ready_o,
    input wk_rob_ptr_t                   rob_dis_tail_i,
    input logic          [  RobCntW-1:0] rob_dis_free_i,
    input logic                          rob_dis_empty_i,
    input logic          [ DECODE_W-1:0] dis_rob_valid_o,
    input wk_uop_t       [ DECODE_W-1:0] dis_rob_uop_o,
    input logic          [IqIntCntW-1:0] isu_dis_free_int_i,
    input logic          [IqMemCntW-1:0] isu_dis_free_mem_i,
    input logic          [ IqFpCntW-1:0] isu_dis_free_fp_i,
    input logic          [ DECODE_W-1:0] dis_isu_valid_o,
    input logic          [   LqCntW-1:0] lsu_dis_lq_free_i,
    input logic          [   SqCntW-1:0] lsu_dis_sq_free_i,
    input logic          [ DECODE_W-1:0] dis_lsu_valid_o,
    input wk_br_update_t                 exu_br_update_i,
    input wk_flush_t                     rob_flush_i
);

  logic kill;
  assign kill = rob_flush_i.valid || (exu_br_update_i.valid && exu_br_update_i.mispredict);

  // ---- Counts of this cycle's dispatch
  int unsigned n_rob;
  int unsigned n_int;
  int unsigned n_mem;
  int unsigned n_fp;
  int unsigned n_lq;
  int unsigned n_sq;
  int unsigned n_ser;
  always_comb begin
    n_rob = 0;
    n_int = 0;
    n_mem = 0;
    n_fp  = 0;
    n_lq  = 0;
    n_sq  = 0;
    n_ser = 0;
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      if (dis_rob_valid_o[k]) begin
        n_rob++;
        if (dis_rob_uop_o[k].iq == IQ_INT) n_int++;
        if (dis_rob_uop_o[k].iq == IQ_MEM) n_mem++;
        if (dis_rob_uop_o[k].iq == IQ_FP) n_fp++;
        if (dis_rob_uop_o[k].op inside {OP_LOAD, OP_LOADU, OP_LR}) n_lq++;
        if (dis_rob_uop_o[k].op inside {OP_STORE, OP_SC, [OP_AMOSWAP : OP_AMOMAXU]}) n_sq++;
        if (dis_rob_uop_o[k].serialize) n_ser++;
      end
    end
  end

  // ---- Group rules
  for (genvar k = 0; k < DECODE_W; k++) begin : g_slot
    if (k > 0) begin : g_contig
      a_in_contiguous :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       ren_dis_valid_i[k] |-> ren_dis_valid_i[k-1]);
      a_rob_contiguous :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       dis_rob_valid_o[k] |-> dis_rob_valid_o[k-1]);
    end
    a_isu_routing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dis_isu_valid_o[k] == (dis_rob_valid_o[k] &&
                                            dis_rob_uop_o[k].iq != IQ_NONE));
    a_lsu_subset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dis_lsu_valid_o[k] |-> dis_rob_valid_o[k]);
  end

  // ---- Resources and kill
  a_within_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   n_rob <= int'(rob_dis_free_i) && n_int <= int'(isu_dis_free_int_i) &&
                   n_mem <= int'(isu_dis_free_mem_i) && n_fp <= int'(isu_dis_free_fp_i) &&
                   n_lq <= int'(lsu_dis_lq_free_i) && n_sq <= int'(lsu_dis_sq_free_i));

  a_lsu_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      dis_lsu_valid_o
  ) == n_lq + n_sq);

  a_nothing_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |-> dis_rob_valid_o == '0);

  a_rob_ptr_at_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dis_rob_valid_o[0] |-> dis_rob_uop_o[0].rob_ptr == rob_dis_tail_i);

  // ---- Serialize
  logic ser_pending_q;  // a serialize op went and the ROB has not been empty since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ser_pending_q <= 1'b0;
    else if (rob_flush_i.valid) ser_pending_q <= 1'b0;
    else if (n_ser > 0) ser_pending_q <= 1'b1;
    else if (rob_dis_empty_i) ser_pending_q <= 1'b0;
  end

  a_serialize_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   n_ser > 0 |-> n_rob == 1 && dis_rob_uop_o[0].serialize && rob_dis_empty_i);

  a_wait_after_serialize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ser_pending_q && !rob_dis_empty_i |-> dis_rob_valid_o == '0);

  // ---- Every op of a group goes exactly once
  int unsigned sent_q;  // ops of the current group already dispatched
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sent_q <= 0;
    else if (kill || dis_ren_ready_o) sent_q <= 0;
    else sent_q <= sent_q + n_rob;
  end

  a_group_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dis_ren_ready_o && ren_dis_valid_i[0] && !kill
                   |-> sent_q + n_rob == $countones(
      ren_dis_valid_i
  ) && n_rob > 0);

  a_group_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_q + n_rob <= $countones(
      ren_dis_valid_i
  ));

  logic unused_inputs;
  assign unused_inputs = ^{ren_dis_uop_i, exu_br_update_i, rob_flush_i};

endmodule
