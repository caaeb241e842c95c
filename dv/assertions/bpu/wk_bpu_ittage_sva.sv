// wk_bpu_ittage_sva: checker of wk_bpu_ittage, bound to every instance by wk_bpu_bind.sv.
// No lookup and no training write during the initialization sweep; a hit needs a lookup;
// writes only from the T stage; a target is written only for a mispredicted target, always with
// a counter write of zero confidence.
module wk_bpu_ittage_sva
  import wk_pkg::*;
  import wk_bpu_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          sweep_q,
    input logic                                          look_p1,
    input logic                                          look_p3_q,
    input logic [ITC_TABLES-1:0]                         hit_p3,
    input logic                                          t_valid_q,
    input logic                                          t_corr_q,
    input logic [ITC_TABLES-1:0]                         w_we,
    input logic [ITC_TABLES-1:0]                         c_we,
    input logic [ITC_TABLES-1:0][ITC_U_W+ITC_CONF_W-1:0] c_data
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_no_lookup_in_sweep :
  assert property (sweep_q |-> !look_p1);

  a_no_training_in_sweep :
  assert property (sweep_q |-> !t_valid_q);

  a_hit_needs_lookup :
  assert property ((|hit_p3) |-> look_p3_q);

  a_writes_only_in_t :
  assert property (!t_valid_q |-> (w_we == '0) && (c_we == '0));

  a_target_write_on_mispredict :
  assert property ((w_we != '0) |-> t_corr_q);

  for (genvar t = 0; t < ITC_TABLES; t++) begin : g_tbl
    a_new_target_zero_confidence :
    assert property (w_we[t] |-> c_we[t] && (c_data[t][ITC_CONF_W-1:0] == '0));
  end

endmodule
