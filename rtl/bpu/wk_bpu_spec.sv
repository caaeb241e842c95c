// wk_bpu_spec: speculative state of the prediction unit, the return stack and the global and
// path histories, with the choice of the cycle's change. In priority order: an external
// redirect restores its checkpoint (when it carries one) and applies its branch; a P4 override
// restores the P4 block's checkpoint and applies its corrected branch; a P3 override likewise
// with the P3 block; a P1 block that enters the FTQ applies its own branch. The change takes
// effect at the end of the cycle (wk_bpu_hist, wk_bpu_ras), so the repaired state is read by
// the P1 block of the next cycle. The outputs depend on the registers of wk_bpu_hist and
// wk_bpu_ras only, never on an input of the same cycle. No handshakes.
module wk_bpu_spec
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned RAS_ENTRIES = wk_cfg_pkg::RAS_ENTRIES
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // External redirect (FTQ)
    input wk_bpu_redirect_t redirect_i,  // valid: it wins over the rest
    // P4 override
    input logic p4_take_i,  // P4 squash without redirect
    input wk_bpu_ckpt_t p4_ckpt_i,  // checkpoint of the P4 block
    input wk_bpu_br_t p4_br_i,  // its corrected branch
    input wk_bpu_pc_hi_t p4_hi_i,  // its PC[63:5]
    input wk_vaddr_t p4_ret_pc_i,  // return address of its branch
    // P3 override
    input logic p3_take_i,  // P3 override without redirect
    input wk_bpu_ckpt_t p3_ckpt_i,  // checkpoint of the P3 block
    input wk_bpu_br_t p3_br_i,  // its overridden branch
    input wk_bpu_pc_hi_t p3_hi_i,  // its PC[63:5]
    input wk_vaddr_t p3_ret_pc_i,  // return address of its branch
    // P1 block
    input logic p1_fire_i,  // enters the FTQ
    input wk_bpu_br_t p1_br_i,  // its predicted branch
    input wk_bpu_pc_hi_t p1_hi_i,  // its PC[63:5]
    input wk_vaddr_t p1_ret_pc_i,  // return address of its branch
    // Current state (registers), read in P1
    output logic [RAS_PTR_W-1:0] ras_ptr_o,  // return-stack top pointer
    output logic ras_top_valid_o,  // the top word was pushed since reset
    output wk_bpu_pc_t ras_top_o,  // return-stack top
    output wk_bpu_ghist_t ghist_o,  // global history
    output wk_bpu_phist_t phist_o  // path history
);

  // Speculative-state change chosen for this cycle (return stack and history).
  typedef struct packed {
    logic         restore;
    wk_bpu_ckpt_t ckpt;
    logic         apply;
    wk_br_type_e  br_type;
    logic         taken;
    wk_vaddr_t    br_pc;
    wk_vaddr_t    ret_pc;
  } spec_upd_t;

  spec_upd_t spec;
  wk_vaddr_t ret_ext;
  logic      spec_push;
  logic      spec_pop;

  assign ret_ext = bpu_ret_pc(
      redirect_i.br_pc[VADDR_W-1:FETCH_BLOCK_OFF_W],
      redirect_i.br_pc[VADDR_W-1:FETCH_BLOCK_OFF_W] + wk_bpu_pc_hi_t'(1),
      redirect_i.br_pc[FETCH_BLOCK_OFF_W-1:1],
      redirect_i.br_rvc
  );

  always_comb begin
    spec = '{
        restore: 1'b0,
        ckpt: redirect_i.ckpt,
        apply: 1'b0,
        br_type: p1_br_i.br_type,
        taken: p1_br_i.taken,
        br_pc: {p1_hi_i, p1_br_i.br_off, 1'b0},
        ret_pc: p1_ret_pc_i
    };
    if (redirect_i.valid) begin
      spec.restore = redirect_i.ckpt_valid;
      spec.apply   = redirect_i.apply;
      spec.br_type = redirect_i.br_type;
      spec.taken   = redirect_i.taken;
      spec.br_pc   = redirect_i.br_pc;
      spec.ret_pc  = ret_ext;
    end else if (p4_take_i) begin
      spec.restore = 1'b1;
      spec.ckpt    = p4_ckpt_i;
      spec.apply   = 1'b1;
      spec.br_type = p4_br_i.br_type;
      spec.taken   = p4_br_i.taken;
      spec.br_pc   = {p4_hi_i, p4_br_i.br_off, 1'b0};
      spec.ret_pc  = p4_ret_pc_i;
    end else if (p3_take_i) begin
      spec.restore = 1'b1;
      spec.ckpt    = p3_ckpt_i;
      spec.apply   = 1'b1;
      spec.br_type = p3_br_i.br_type;
      spec.taken   = p3_br_i.taken;
      spec.br_pc   = {p3_hi_i, p3_br_i.br_off, 1'b0};
      spec.ret_pc  = p3_ret_pc_i;
    end else if (p1_fire_i) begin
      spec.apply = p1_br_i.br_valid;
    end
  end

  assign spec_push = spec.apply && spec.taken && bpu_is_push(spec.br_type);
  assign spec_pop  = spec.apply && spec.taken && (spec.br_type == BR_RET);

  wk_bpu_hist u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .restore_i      (spec.restore),
      .restore_ghist_i(spec.ckpt.ghist),
      .restore_phist_i(spec.ckpt.phist),
      .apply_i        (spec.apply),
      .apply_type_i   (spec.br_type),
      .apply_taken_i  (spec.taken),
      .apply_br_pc_i  (spec.br_pc),
      .ghist_o        (ghist_o),
      .phist_o        (phist_o)
  );

  wk_bpu_ras #(
      .RAS_ENTRIES(RAS_ENTRIES)
  ) u_ras (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .top_ptr_o          (ras_ptr_o),
      .top_valid_o        (ras_top_valid_o),
      .top_o              (ras_top_o),
      .restore_i          (spec.restore),
      .restore_ptr_i      (spec.ckpt.ras_ptr),
      .restore_top_valid_i(spec.ckpt.ras_top_valid),
      .restore_top_i      (spec.ckpt.ras_top),
      .push_i             (spec_push),
      .push_pc_i          (spec.ret_pc[VADDR_W-1:1]),
      .pop_i              (spec_pop)
  );

  // Fields that the speculative state does not need (the redirect PC, the branch targets and
  // the prediction flags other than the direction); wk_bpu uses them.
  logic unused_fields;
  assign unused_fields = ^{redirect_i.pc, p4_br_i, p3_br_i, p1_br_i};

endmodule
