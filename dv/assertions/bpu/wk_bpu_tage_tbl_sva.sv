// wk_bpu_tage_tbl_sva: checker of wk_bpu_tage, bound to every instance by wk_bpu_bind.sv.
// No lookup and no training write during the initialization sweep; the provider is the
// longest hitting table and the alternate the longest one below it; training writes go to
// tables at or above the provider, at most one counter-and-tag allocation per message.
module wk_bpu_tage_tbl_sva
  import wk_pkg::*;
  import wk_bpu_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           sweep_q,
    input logic                           look_p1,
    input logic                           t_valid_q,
    input logic         [TAGE_TABLES-1:0] hit_p3,
    input logic                           prov_valid,
    input logic         [TAGE_PROV_W-1:0] prov,
    input logic                           alt_valid,
    input logic         [TAGE_PROV_W-1:0] alt,
    input logic         [TAGE_TABLES-1:0] w_we,
    input logic         [TAGE_TABLES-1:0] u_we,
    input wk_bpu_meta_t                   t_meta_q
);

  // Tables above the provider of the message in T (all of them without a provider).
  logic [TAGE_TABLES-1:0] above;

  always_comb begin
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      above[t] = !t_meta_q.prov_valid || (TAGE_PROV_W'(t) > t_meta_q.prov);
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_no_lookup_in_sweep :
  assert property (sweep_q |-> !look_p1);

  a_no_training_in_sweep :
  assert property (sweep_q |-> !t_valid_q);

  a_provider_valid :
  assert property (prov_valid == (hit_p3 != '0));

  a_provider_longest :
  assert property (prov_valid |-> hit_p3[prov] && ((hit_p3 >> prov) == 1));

  a_alternate_below :
  assert property (alt_valid |-> hit_p3[alt] && (alt < prov) &&
      (((hit_p3 & ~(TAGE_TABLES'(1) << prov)) >> alt) == 1));

  a_writes_only_in_t :
  assert property (!t_valid_q && !sweep_q |-> (w_we == '0) && (u_we == '0));

  // The provider's word, plus at most one allocation above it.
  a_one_allocation :
  assert property (t_valid_q |-> $onehot0(w_we & above));

  a_no_write_below_provider :
  assert property (t_valid_q && t_meta_q.prov_valid |->
      ((w_we | u_we) & ~above & ~(TAGE_TABLES'(1) << t_meta_q.prov)) == '0);

endmodule
