// wk_isu_sva: checker bound into wk_isu.
// Outputs never carry an op that the resolution or flush of the same cycle kills; at most one
// source drives wakeup bus 1; no dispatch to IQ_NONE; the LSU's load report comes in the M3
// cycle of every tracked load, only then, and names its destination; no result bus writes
// integer register 0 and no two buses write the same register; the divider grant only while
// requested; the store-data read port serves one stage at a time.
module wk_isu_sva
  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter int unsigned DIS_W = DECODE_W
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic          [DIS_W-1:0] dis_isu_valid_i,
    input wk_uop_t       [DIS_W-1:0] dis_isu_uop_i,
    input wk_br_update_t             exu_br_update_i,
    input wk_flush_t                 rob_flush_i,
    input wk_exec_req_t  [      2:0] isu_exu_req_o,
    input wk_exec_req_t              isu_lsu_req_o,
    input wk_std_t                   isu_lsu_std_o,
    input wk_exec_req_t              isu_fpu_req_o,
    input logic                      alu1_wake,
    input logic                      mul_wake_q,
    input wk_wakeup_t                exu_isu_div_wakeup_i,
    input logic                      exu_isu_div_req_i,
    input logic                      isu_exu_div_gnt_o,
    input wk_load_spec_t             lsu_isu_load_spec_i,
    input logic                      ld_m3_valid,
    input wk_isu_tag_t               ld_m3_tag,
    input wk_wb_t        [BUS_N-1:0] wb,
    input logic                      std_rr_valid,
    input logic                      mem_rr_sfence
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

  logic flush;
  assign flush = rob_flush_i.valid;

  for (genvar p = 0; p < 3; p++) begin : g_int
    a_int_not_killed :
    assert property (isu_exu_req_o[p].valid |-> !op_kill(
        isu_exu_req_o[p].uop.br_mask, exu_br_update_i, flush
    ));
  end

  a_mem_not_killed :
  assert property (isu_lsu_req_o.valid |-> !op_kill(
      isu_lsu_req_o.uop.br_mask, exu_br_update_i, flush
  ));
  a_std_not_killed :
  assert property (isu_lsu_std_o.valid |-> !op_kill(isu_lsu_std_o.br_mask, exu_br_update_i, flush));
  a_fp_not_killed :
  assert property (isu_fpu_req_o.valid |-> !op_kill(
      isu_fpu_req_o.uop.br_mask, exu_br_update_i, flush
  ));

  a_wake_p1_one_source :
  assert property ($onehot0({alu1_wake, mul_wake_q, exu_isu_div_wakeup_i.valid}));

  a_div_gnt_requested :
  assert property (isu_exu_div_gnt_o |-> exu_isu_div_req_i);

  a_data_port_one_user :
  assert property (!(std_rr_valid && mem_rr_sfence));

  for (genvar k = 0; k < DIS_W; k++) begin : g_dis
    a_dis_queue :
    assert property (dis_isu_valid_i[k] |-> dis_isu_uop_i[k].iq != IQ_NONE);
  end

  a_load_spec_tracked :
  assert property (lsu_isu_load_spec_i.valid |->
                   ld_m3_valid && (lsu_isu_load_spec_i.fp == ld_m3_tag.fp) &&
                   (lsu_isu_load_spec_i.pdst == ld_m3_tag.preg));
  // Every tracked load is reported in its M3 cycle: a missing report cancels the load as if it
  // had missed, which replays its dependents needlessly (cycles lost, no wrong result).
  a_load_spec_reported :
  assert property (ld_m3_valid |-> lsu_isu_load_spec_i.valid);

  for (genvar b = 0; b < BUS_N; b++) begin : g_bus
    a_bus_not_x0 :
    assert property (wb[b].valid && !wb[b].fp |-> wb[b].pdst != '0);
    for (genvar c = b + 1; c < BUS_N; c++) begin : g_pair
      a_bus_distinct :
      assert property (!(wb[b].valid && wb[c].valid && (wb[b].fp == wb[c].fp) &&
                         (wb[b].pdst == wb[c].pdst)));
    end
  end

endmodule
