// wk_bpu_hist: speculative global and path history of the prediction unit.
// ghist holds one bit per predicted block whose applied branch is conditional (its direction,
// youngest in bit 0); phist holds PATH_BITS bits of the PC of every taken branch (youngest in
// the low bits). Each cycle the history is optionally restored from a checkpoint and then the
// effect of one branch is applied; both happen at the end of the cycle (no latency for the
// repair: the restored value is in the registers in the next cycle, and the folded histories
// of the TAGE and indirect predictors are computed from these registers in P1).
// No handshakes. Reset: both registers to zero.
module wk_bpu_hist
  import wk_pkg::*;
  import wk_bpu_pkg::*;
(
    input  logic          clk_i,            // clock
    input  logic          rst_ni,           // asynchronous reset, active low
    // Repair and effect of the cycle
    input  logic          restore_i,        // restore from the checkpoint histories below
    input  wk_bpu_ghist_t restore_ghist_i,
    input  wk_bpu_phist_t restore_phist_i,
    input  logic          apply_i,          // apply the branch below (after the restore)
    input  wk_br_type_e   apply_type_i,
    input  logic          apply_taken_i,
    input  wk_vaddr_t     apply_br_pc_i,    // PC of the applied branch
    // Current histories (before the P1 block's effect)
    output wk_bpu_ghist_t ghist_o,
    output wk_bpu_phist_t phist_o
);

  wk_bpu_ghist_t ghist_q;
  wk_bpu_ghist_t ghist_base;
  wk_bpu_ghist_t ghist_d;
  wk_bpu_phist_t phist_q;
  wk_bpu_phist_t phist_base;
  wk_bpu_phist_t phist_d;
  logic          shift_dir;
  logic          shift_path;

  assign shift_dir = apply_i && (apply_type_i == BR_COND);
  assign shift_path = apply_i && apply_taken_i && (apply_type_i != BR_NONE);
  assign ghist_base = restore_i ? restore_ghist_i : ghist_q;
  assign phist_base = restore_i ? restore_phist_i : phist_q;
  assign ghist_d = shift_dir ? {ghist_base[GHIST_W-2:0], apply_taken_i} : ghist_base;
  assign phist_d = shift_path ? {phist_base[PHIST_W-PATH_BITS-1:0], bpu_path_bits(
      apply_br_pc_i[8:1]
  )} : phist_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q <= '0;
      phist_q <= '0;
    end else begin
      ghist_q <= ghist_d;
      phist_q <= phist_d;
    end
  end

  assign ghist_o = ghist_q;
  assign phist_o = phist_q;

  // Only PC bits [8:1] enter the path history.
  logic unused_pc_bits;
  assign unused_pc_bits = ^{apply_br_pc_i[VADDR_W-1:9], apply_br_pc_i[0]};

endmodule
