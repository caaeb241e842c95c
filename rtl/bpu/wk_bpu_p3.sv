// wk_bpu_p3: the P3 override of the prediction unit. The TAGE-class direction predictor
// (wk_bpu_tage) is looked up in P1 for a block that hits the L1-BTB with a conditional branch
// whose alternate bit is set, the indirect target predictor (wk_bpu_ittage) for one with an
// indirect jump or call. Both answer in P3, where the block's branch is overridden when the
// result differs from the P1 prediction (direction, or target on an indirect-table hit). The
// P3 write of the block's FTQ entry (metadata, maybe the override) is dropped by a P4 squash
// of the same cycle; the external redirect is applied by the caller. Latency: lookup in P1,
// result in P3 (two cycles), training one cycle after the message is accepted.
// No handshakes: the P1 block moves to P2 on p1_fire_i, the P2 block to P3 on p2_valid_i.
module wk_bpu_p3
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned TAGE_ENTRIES   = wk_cfg_pkg::TAGE_ENTRIES,
    parameter int unsigned TAGE_TAG_W     = wk_cfg_pkg::TAGE_TAG_W,
    parameter int unsigned ITTAGE_ENTRIES = wk_cfg_pkg::ITTAGE_ENTRIES,
    parameter int unsigned ITTAGE_TAG_W   = wk_cfg_pkg::ITTAGE_TAG_W
) (
    input  logic          clk_i,           // clock
    input  logic          rst_ni,          // asynchronous reset, active low
    // Predictor enables (control register)
    input  logic          tage_en_i,       // TAGE lookups and override
    input  logic          ittage_en_i,     // indirect-table lookups and override
    // P1 block
    input  logic          p1_br_valid_i,   // the P1 prediction has a branch
    input  wk_br_type_e   p1_l1_type_i,    // the L1-BTB entry's branch type
    input  logic          p1_l1_alt_i,     // the L1-BTB entry's alternate-direction bit
    input  wk_vaddr_t     p1_pc_i,         // block start PC
    input  wk_bpu_ghist_t p1_ghist_i,      // global history before the block
    input  wk_bpu_phist_t p1_phist_i,      // path history before the block
    input  logic          p1_fire_i,       // the P1 block moves to P2
    output logic          p1_tage_look_o,  // TAGE lookup of the P1 block
    output logic          p1_itc_look_o,   // indirect-table lookup of the P1 block
    // P2 and P3 blocks
    input  logic          p2_valid_i,      // the P2 block moves to P3
    input  logic          p3_valid_i,      // a block is in P3
    input  wk_vaddr_t     p3_pc_i,         // its start PC
    input  wk_bpu_br_t    p3_br_i,         // its P1 prediction
    input  logic          p3_bim_taken_i,  // its bimodal direction
    input  logic          p4_squash_i,     // a P4 override in this cycle kills the P3 block
    output logic          p3_wr_o,         // P3 write of the block's FTQ entry
    output logic          p3_hook_o,       // ... and it overrides the P1 prediction
    output logic          p3_tage_ovr_o,   // the TAGE direction differs
    output logic          p3_itc_ovr_o,    // the indirect-table target differs
    output wk_bpu_br_t    p3_br_o,         // the overridden branch
    output wk_bpu_pc_hi_t p3_hi_o,         // PC[63:5] of the P3 block
    output wk_vaddr_t     p3_next_o,       // next PC after the overridden branch
    output wk_vaddr_t     p3_ret_o,        // return address of the block's branch
    output wk_bpu_meta_t  p3_meta_o,       // metadata for the FTQ entry
    // Training
    input  logic          train_fire_i,    // training message accepted this cycle
    input  wk_bpu_train_t train_i,
    // Status
    output logic          tage_sweep_o,    // TAGE initialization sweep in progress
    output logic          itc_sweep_o      // indirect-table initialization sweep in progress
);

  logic          tage_look_p3;
  logic          tage_pred_p3;
  wk_bpu_meta_t  tage_meta_p3;
  logic          itc_look_p3;
  logic          itc_hit_p3;
  wk_vaddr_t     itc_target_p3;
  wk_bpu_meta_t  itc_meta_p3;
  wk_bpu_pc_hi_t hi_inc_p3;

  assign p1_tage_look_o = tage_en_i && p1_br_valid_i && (p1_l1_type_i == BR_COND) && p1_l1_alt_i;
  assign p1_itc_look_o = ittage_en_i && p1_br_valid_i &&
      ((p1_l1_type_i == BR_IJUMP) || (p1_l1_type_i == BR_ICALL));

  wk_bpu_tage #(
      .TAGE_ENTRIES(TAGE_ENTRIES),
      .TAGE_TAG_W  (TAGE_TAG_W)
  ) u_tage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .p1_look_i     (p1_tage_look_o),
      .p1_pc_i       (p1_pc_i),
      .p1_ghist_i    (p1_ghist_i),
      .p1_fire_i     (p1_fire_i),
      .p2_valid_i    (p2_valid_i),
      .p3_bim_taken_i(p3_bim_taken_i),
      .p3_look_o     (tage_look_p3),
      .p3_pred_o     (tage_pred_p3),
      .p3_meta_o     (tage_meta_p3),
      .train_fire_i  (train_fire_i),
      .train_i       (train_i),
      .sweep_o       (tage_sweep_o)
  );

  wk_bpu_ittage #(
      .ITTAGE_ENTRIES(ITTAGE_ENTRIES),
      .ITTAGE_TAG_W  (ITTAGE_TAG_W)
  ) u_ittage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .p1_look_i      (p1_itc_look_o),
      .p1_pc_i        (p1_pc_i),
      .p1_phist_i     (p1_phist_i),
      .p1_fire_i      (p1_fire_i),
      .p2_valid_i     (p2_valid_i),
      .p3_btb_target_i(p3_br_i.target),
      .p3_look_o      (itc_look_p3),
      .p3_hit_o       (itc_hit_p3),
      .p3_target_o    (itc_target_p3),
      .p3_meta_o      (itc_meta_p3),
      .train_fire_i   (train_fire_i),
      .train_i        (train_i),
      .sweep_o        (itc_sweep_o)
  );

  // The lookups imply an L1-BTB hit with a branch of their type (P1), so the P3 block's own
  // branch is the one corrected.
  assign p3_tage_ovr_o = tage_look_p3 && (tage_pred_p3 != p3_br_i.taken);
  assign p3_itc_ovr_o = itc_look_p3 && itc_hit_p3 && (itc_target_p3 != p3_br_i.target);
  assign p3_wr_o = p3_valid_i && (tage_look_p3 || itc_look_p3) && !p4_squash_i;
  assign p3_hook_o = p3_wr_o && (p3_tage_ovr_o || p3_itc_ovr_o);
  assign p3_meta_o = tage_meta_p3 | itc_meta_p3;

  always_comb begin
    p3_br_o = p3_br_i;
    if (tage_look_p3) p3_br_o.taken = tage_pred_p3;
    if (itc_look_p3 && itc_hit_p3) p3_br_o.target = itc_target_p3;
  end

  assign p3_hi_o   = p3_pc_i[VADDR_W-1:FETCH_BLOCK_OFF_W];
  assign hi_inc_p3 = p3_hi_o + wk_bpu_pc_hi_t'(1);
  assign p3_next_o = p3_br_o.taken ? p3_br_o.target : {hi_inc_p3, FETCH_BLOCK_OFF_W'(0)};
  assign p3_ret_o  = bpu_ret_pc(p3_hi_o, hi_inc_p3, p3_br_i.br_off, p3_br_i.br_rvc);

  // Only the P3 block's PC[63:5] is needed here (its branch offset is in the prediction).
  logic unused_pc_off;
  assign unused_pc_off = ^p3_pc_i[FETCH_BLOCK_OFF_W-1:0];

endmodule
