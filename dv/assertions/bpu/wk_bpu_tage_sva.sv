// wk_bpu_tage_sva: checker of the P3 override of wk_bpu (TAGE and indirect predictors), bound
// to every instance by wk_bpu_bind.sv. A P3 write never leaves with a P4 squash; a P4
// correction without squash and a P3 write in one cycle both leave, for different entries (no
// lost update); an override is a TAGE or an indirect one, never both; the P3 write names the
// P3 block; a disabled predictor makes no lookup; an override costs two bubbles.
module wk_bpu_tage_sva
  import wk_pkg::*;
  import wk_bpu_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    // Internal state
    input logic        valid_p2_q,
    input logic        valid_p3_q,
    input wk_ftq_idx_t p3_ftq_idx,
    input logic        ext,
    input logic        hit_p4,
    input logic        squash_p4,
    input logic        hook_p3,
    input logic        p3_take,
    input logic        tage_ovr_p3,
    input logic        itc_ovr_p3,
    input logic        tage_look_p1,
    input logic        itc_look_p1,
    // Ports
    input logic        tage_en_i,
    input logic        ittage_en_i,
    input logic        bpu_ftq_enq_valid_o,
    input wk_bpu_ovr_t bpu_ftq_ovr_o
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

  default disable iff (off); a_p3_not_with_p4_squash :
  assert property (squash_p4 |-> !bpu_ftq_ovr_o.p3.valid);

  // The P4 block is older than the P3 block: both corrections leave in one cycle.
  a_p3_and_p4_both_leave :
  assert property (hit_p4 && !squash_p4 && hook_p3 |->
      bpu_ftq_ovr_o.valid && bpu_ftq_ovr_o.p3.valid && bpu_ftq_ovr_o.p3.ovr);

  a_p3_p4_distinct :
  assert property (bpu_ftq_ovr_o.valid && bpu_ftq_ovr_o.p3.valid |->
      bpu_ftq_ovr_o.ftq_idx != bpu_ftq_ovr_o.p3.ftq_idx);

  a_one_override_kind :
  assert property (!(tage_ovr_p3 && itc_ovr_p3));

  a_p3_write_is_p3_block :
  assert property (bpu_ftq_ovr_o.p3.valid |->
      valid_p3_q && (bpu_ftq_ovr_o.p3.ftq_idx == p3_ftq_idx));

  a_p3_override_flag :
  assert property (bpu_ftq_ovr_o.p3.ovr == (bpu_ftq_ovr_o.p3.valid && hook_p3));

  a_tage_disabled :
  assert property (!tage_en_i |-> !tage_look_p1);

  a_ittage_disabled :
  assert property (!ittage_en_i |-> !itc_look_p1);

  a_lookups_exclusive :
  assert property (!(tage_look_p1 && itc_look_p1));

  // Two bubbles: the override replaces the P1 enqueue of its cycle and kills P2.
  a_p3_no_enqueue :
  assert property (hook_p3 |-> !bpu_ftq_enq_valid_o);

  a_p3_two_bubbles :
  assert property (p3_take |=> !valid_p2_q && !valid_p3_q);

  a_p3_take_rule :
  assert property (p3_take == (hook_p3 && !ext));

  a_p3_known :
  assert property (!$isunknown({bpu_ftq_ovr_o.p3.valid, bpu_ftq_ovr_o.p3.ovr}));

endmodule
