// wk_rename: register rename, stage R1, with its output register (the input of dispatch S1).
// Takes the decode group (DECODE_W slots, all or nothing: it moves when dec_ren_valid_i[0] and
// ren_dec_ready_o) and, in the same cycle, reads the integer and FP maps, resolves the
// dependencies inside the group, takes registers from the free lists and checkpoints for ops
// with br_alloc; the renamed group is in the output register (ren_dis_valid_o/ren_dis_uop_o)
// from the next cycle until dis_ren_ready_i. ren_dec_ready_o is low while the output register
// is held, while either free list or the free checkpoints hold fewer than DECODE_W (whatever
// the group needs: the ready depends on registers, not on this cycle's group), and in a flush
// or mispredict cycle. Latency: one cycle.
// Recovery at the edge: a mispredict restores the maps and free-list heads from checkpoint
// br_tag and frees the younger checkpoints; a flush restores them from the committed state.
// Both clear the output register. A resolution clears its bit from every br_mask in R1 and in
// the output register in the same cycle. Commit updates the committed maps and frees old_pdst.
module wk_rename
  import wk_pkg::*;
#(
    parameter int unsigned DECODE_W       = wk_cfg_pkg::DECODE_W,
    parameter int unsigned COMMIT_W       = wk_cfg_pkg::COMMIT_W,
    parameter int unsigned INT_PREGS      = wk_cfg_pkg::INT_PREGS,
    parameter int unsigned FP_PREGS       = wk_cfg_pkg::FP_PREGS,
    parameter int unsigned BR_CHECKPOINTS = wk_cfg_pkg::BR_CHECKPOINTS
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Decode group (D1 register)
    input  logic          [DECODE_W-1:0] dec_ren_valid_i,  // slots valid from slot 0
    input  wk_uop_t       [DECODE_W-1:0] dec_ren_uop_i,    // decoded ops, slot 0 oldest
    output logic                         ren_dec_ready_o,  // the group is renamed at this edge
    // Renamed group to dispatch (R1 output register)
    output logic          [DECODE_W-1:0] ren_dis_valid_o,
    output wk_uop_t       [DECODE_W-1:0] ren_dis_uop_o,
    input  logic                         dis_ren_ready_i,  // dispatch takes the whole group
    // Branch resolution, flush
    input  wk_br_update_t                exu_br_update_i,
    input  wk_flush_t                    rob_flush_i,
    // Commit, slot 0 oldest
    input  wk_commit_t    [COMMIT_W-1:0] rob_ren_commit_i
);

  localparam int unsigned IntPregW = $clog2(INT_PREGS);
  localparam int unsigned FpPregW = $clog2(FP_PREGS);
  localparam int unsigned TagW = (BR_CHECKPOINTS > 1) ? $clog2(BR_CHECKPOINTS) : 1;

  // ---- Parameter checks (the uop fields are sized by wk_cfg_pkg)
  if (DECODE_W < 1 || DECODE_W > BR_CHECKPOINTS || COMMIT_W < 1) begin : g_bad_width
    $error("wk_rename: need 1 <= DECODE_W <= BR_CHECKPOINTS and COMMIT_W >= 1");
  end
  if (INT_PREGS <= 32 + DECODE_W || FP_PREGS <= 32 + DECODE_W) begin : g_bad_pregs
    $error("wk_rename: INT_PREGS and FP_PREGS must exceed 32 + DECODE_W");
  end
  if (IntPregW > PREG_W || FpPregW > PREG_W) begin : g_bad_preg_w
    $error("wk_rename: INT_PREGS and FP_PREGS must fit wk_preg_t");
  end
  if (BR_CHECKPOINTS != $bits(wk_br_mask_t) || TagW != $bits(wk_br_tag_t)) begin : g_bad_ckpt
    $error("wk_rename: BR_CHECKPOINTS must match wk_br_mask_t and wk_br_tag_t");
  end

  // ---- Kill and resolution
  logic kill;  // flush or mispredict: nothing is renamed, the output register is cleared
  logic flush;
  logic mispredict;
  logic [BR_CHECKPOINTS-1:0] resolve_oh;
  assign flush = rob_flush_i.valid;
  assign mispredict = exu_br_update_i.valid && exu_br_update_i.mispredict && !flush;
  assign kill = flush || (exu_br_update_i.valid && exu_br_update_i.mispredict);
  always_comb begin
    resolve_oh = '0;
    if (exu_br_update_i.valid) resolve_oh[exu_br_update_i.br_tag] = 1'b1;
  end

  // ---- Slot requests (R1)
  logic [DECODE_W-1:0] wr_r1;  // slot writes a destination (never integer x0)
  logic [DECODE_W-1:0] int_req_r1;
  logic [DECODE_W-1:0] fp_req_r1;
  logic [DECODE_W-1:0] br_req_r1;
  logic [DECODE_W-1:0][4:0] ldst_r1;
  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      wr_r1[k] = dec_ren_valid_i[k] && dec_ren_uop_i[k].rd_we &&
          (dec_ren_uop_i[k].rd_fp || (dec_ren_uop_i[k].ldst != 5'd0));
      int_req_r1[k] = wr_r1[k] && !dec_ren_uop_i[k].rd_fp;
      fp_req_r1[k] = wr_r1[k] && dec_ren_uop_i[k].rd_fp;
      br_req_r1[k] = dec_ren_valid_i[k] && dec_ren_uop_i[k].br_alloc;
      ldst_r1[k] = dec_ren_uop_i[k].ldst;
    end
  end

  // ---- Handshake
  // The ready does not look at the group: it needs DECODE_W free registers in each list and
  // DECODE_W free checkpoints, counted from registers only, which covers any group (a group
  // needs at most DECODE_W of each). Looking at the group's requests put the decode valids, the
  // request count and the compare with the free count in front of the ready, an in-to-out path
  // of rename. The cost is a stall when fewer than DECODE_W are free and the group needs fewer.
  // The per-group checks (int_ok_r1 and the others) still hold whenever the group is renamed.
  logic fire_r1;  // the group is renamed at this edge
  logic int_ok_r1;
  logic fp_ok_r1;
  logic ckpt_ok_r1;
  logic int_room_r1;  // at least DECODE_W free integer registers
  logic fp_room_r1;  // at least DECODE_W free FP registers
  logic ckpt_room_r1;  // at least DECODE_W free checkpoints
  logic out_free_r1;  // the output register can take a group at this edge
  assign out_free_r1 = !ren_dis_valid_o[0] || dis_ren_ready_i;
  assign ren_dec_ready_o = out_free_r1 && int_room_r1 && fp_room_r1 && ckpt_room_r1 && !kill;
  assign fire_r1 = dec_ren_valid_i[0] && ren_dec_ready_o;

  // ---- Checkpoint tags
  logic [DECODE_W-1:0][TagW-1:0] br_tag_r1;
  logic [DECODE_W-1:0][BR_CHECKPOINTS-1:0] br_mask_r1;
  logic [BR_CHECKPOINTS-1:0] ckpt_held;

  wk_ren_ckpt #(
      .CKPTS(BR_CHECKPOINTS),
      .REN_W(DECODE_W)
  ) u_ckpt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (br_req_r1),
      .alloc_fire_i (fire_r1),
      .alloc_ok_o   (ckpt_ok_r1),
      .alloc_room_o (ckpt_room_r1),
      .alloc_tag_o  (br_tag_r1),
      .alloc_mask_o (br_mask_r1),
      .held_o       (ckpt_held),
      .resolve_i    (exu_br_update_i.valid && !flush),
      .resolve_tag_i(exu_br_update_i.br_tag),
      .mispredict_i (mispredict),
      .flush_i      (flush)
  );

  // ---- Commit decode
  logic [COMMIT_W-1:0] cmt_int_we;
  logic [COMMIT_W-1:0] cmt_fp_we;
  logic [COMMIT_W-1:0][4:0] cmt_ldst;
  logic [COMMIT_W-1:0][IntPregW-1:0] cmt_int_pdst;
  logic [COMMIT_W-1:0][IntPregW-1:0] cmt_int_old;
  logic [COMMIT_W-1:0][FpPregW-1:0] cmt_fp_pdst;
  logic [COMMIT_W-1:0][FpPregW-1:0] cmt_fp_old;
  always_comb begin
    for (int unsigned c = 0; c < COMMIT_W; c++) begin
      cmt_int_we[c] = rob_ren_commit_i[c].valid && rob_ren_commit_i[c].rd_we &&
          !rob_ren_commit_i[c].rd_fp && (rob_ren_commit_i[c].ldst != 5'd0);
      cmt_fp_we[c] = rob_ren_commit_i[c].valid && rob_ren_commit_i[c].rd_we &&
          rob_ren_commit_i[c].rd_fp;
      cmt_ldst[c] = rob_ren_commit_i[c].ldst;
      cmt_int_pdst[c] = IntPregW'(rob_ren_commit_i[c].pdst);
      cmt_int_old[c] = IntPregW'(rob_ren_commit_i[c].old_pdst);
      cmt_fp_pdst[c] = FpPregW'(rob_ren_commit_i[c].pdst);
      cmt_fp_old[c] = FpPregW'(rob_ren_commit_i[c].old_pdst);
    end
  end

  // ---- Free lists
  logic [DECODE_W-1:0][IntPregW-1:0] int_pdst_r1;
  logic [DECODE_W-1:0][FpPregW-1:0] fp_pdst_r1;
  logic [$clog2(INT_PREGS-32+1)-1:0] int_free_count;
  logic [$clog2(FP_PREGS-32+1)-1:0] fp_free_count;

  wk_freelist #(
      .NUM_PREGS(INT_PREGS),
      .ALLOC_W  (DECODE_W),
      .FREE_W   (COMMIT_W),
      .CKPTS    (BR_CHECKPOINTS)
  ) u_int_freelist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (int_req_r1),
      .alloc_fire_i (fire_r1),
      .alloc_preg_o (int_pdst_r1),
      .alloc_ok_o   (int_ok_r1),
      .free_count_o (int_free_count),
      .ckpt_we_i    (br_req_r1),
      .ckpt_tag_i   (br_tag_r1),
      .restore_i    (mispredict),
      .restore_tag_i(exu_br_update_i.br_tag),
      .flush_i      (flush),
      .commit_we_i  (cmt_int_we),
      .commit_old_i (cmt_int_old)
  );

  wk_freelist #(
      .NUM_PREGS(FP_PREGS),
      .ALLOC_W  (DECODE_W),
      .FREE_W   (COMMIT_W),
      .CKPTS    (BR_CHECKPOINTS)
  ) u_fp_freelist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (fp_req_r1),
      .alloc_fire_i (fire_r1),
      .alloc_preg_o (fp_pdst_r1),
      .alloc_ok_o   (fp_ok_r1),
      .free_count_o (fp_free_count),
      .ckpt_we_i    (br_req_r1),
      .ckpt_tag_i   (br_tag_r1),
      .restore_i    (mispredict),
      .restore_tag_i(exu_br_update_i.br_tag),
      .flush_i      (flush),
      .commit_we_i  (cmt_fp_we),
      .commit_old_i (cmt_fp_old)
  );

  assign int_room_r1 = (int_free_count >= $bits(int_free_count)'(DECODE_W));
  assign fp_room_r1  = (fp_free_count >= $bits(fp_free_count)'(DECODE_W));

  // ---- New destination of each slot (zero when it writes none)
  wk_preg_t [DECODE_W-1:0] pdst_r1;
  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      if (!wr_r1[k]) pdst_r1[k] = '0;
      else if (dec_ren_uop_i[k].rd_fp) pdst_r1[k] = wk_preg_t'(fp_pdst_r1[k]);
      else pdst_r1[k] = wk_preg_t'(int_pdst_r1[k]);
    end
  end

  // ---- Maps
  logic [31:0][IntPregW-1:0] int_map;
  logic [31:0][ FpPregW-1:0] fp_map;

  wk_rename_map #(
      .NUM_PREGS(INT_PREGS),
      .ZERO_REG (1'b1),
      .REN_W    (DECODE_W),
      .CMT_W    (COMMIT_W),
      .CKPTS    (BR_CHECKPOINTS)
  ) u_int_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .map_o        (int_map),
      .ren_we_i     (int_req_r1),
      .ren_ldst_i   (ldst_r1),
      .ren_pdst_i   (int_pdst_r1),
      .ren_fire_i   (fire_r1),
      .ckpt_we_i    (br_req_r1),
      .ckpt_tag_i   (br_tag_r1),
      .restore_i    (mispredict),
      .restore_tag_i(exu_br_update_i.br_tag),
      .flush_i      (flush),
      .cmt_we_i     (cmt_int_we),
      .cmt_ldst_i   (cmt_ldst),
      .cmt_pdst_i   (cmt_int_pdst)
  );

  wk_rename_map #(
      .NUM_PREGS(FP_PREGS),
      .ZERO_REG (1'b0),
      .REN_W    (DECODE_W),
      .CMT_W    (COMMIT_W),
      .CKPTS    (BR_CHECKPOINTS)
  ) u_fp_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .map_o        (fp_map),
      .ren_we_i     (fp_req_r1),
      .ren_ldst_i   (ldst_r1),
      .ren_pdst_i   (fp_pdst_r1),
      .ren_fire_i   (fire_r1),
      .ckpt_we_i    (br_req_r1),
      .ckpt_tag_i   (br_tag_r1),
      .restore_i    (mispredict),
      .restore_tag_i(exu_br_update_i.br_tag),
      .flush_i      (flush),
      .cmt_we_i     (cmt_fp_we),
      .cmt_ldst_i   (cmt_ldst),
      .cmt_pdst_i   (cmt_fp_pdst)
  );

  // ---- Operand lookup: operands 0..2 are the sources, operand 3 the destination (old_pdst).
  // An operand takes the pdst of the youngest older slot of the group that writes the same
  // register of the same file, else the speculative map entry (integer x0 maps to 0).
  localparam int unsigned Operands = 4;
  logic [DECODE_W-1:0][Operands-1:0][4:0] opnd_lreg_r1;
  logic [DECODE_W-1:0][Operands-1:0] opnd_fp_r1;
  wk_preg_t [DECODE_W-1:0][Operands-1:0] opnd_preg_r1;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      opnd_lreg_r1[k][0] = dec_ren_uop_i[k].lrs1;
      opnd_lreg_r1[k][1] = dec_ren_uop_i[k].lrs2;
      opnd_lreg_r1[k][2] = dec_ren_uop_i[k].lrs3;
      opnd_lreg_r1[k][3] = dec_ren_uop_i[k].ldst;
      opnd_fp_r1[k][0]   = dec_ren_uop_i[k].rs1_fp;
      opnd_fp_r1[k][1]   = dec_ren_uop_i[k].rs2_fp;
      opnd_fp_r1[k][2]   = dec_ren_uop_i[k].rs3_fp;
      opnd_fp_r1[k][3]   = dec_ren_uop_i[k].rd_fp;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      for (int unsigned o = 0; o < Operands; o++) begin
        if (opnd_fp_r1[k][o]) opnd_preg_r1[k][o] = wk_preg_t'(fp_map[opnd_lreg_r1[k][o]]);
        else opnd_preg_r1[k][o] = wk_preg_t'(int_map[opnd_lreg_r1[k][o]]);
        for (int unsigned j = 0; j < k; j++) begin
          if (wr_r1[j] && (dec_ren_uop_i[j].rd_fp == opnd_fp_r1[k][o]) &&
              (dec_ren_uop_i[j].ldst == opnd_lreg_r1[k][o])) begin
            opnd_preg_r1[k][o] = pdst_r1[j];
          end
        end
      end
    end
  end

  wk_uop_t [DECODE_W-1:0] uop_r1;  // renamed ops
  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      uop_r1[k]          = dec_ren_uop_i[k];
      uop_r1[k].rd_we    = wr_r1[k];
      uop_r1[k].prs1     = opnd_preg_r1[k][0];
      uop_r1[k].prs2     = opnd_preg_r1[k][1];
      uop_r1[k].prs3     = opnd_preg_r1[k][2];
      uop_r1[k].pdst     = pdst_r1[k];
      uop_r1[k].old_pdst = wr_r1[k] ? opnd_preg_r1[k][3] : '0;
      uop_r1[k].br_tag   = br_tag_r1[k];
      uop_r1[k].br_mask  = br_mask_r1[k];
    end
  end

  // ---- Output register
  logic [DECODE_W-1:0] out_valid_q;
  logic [DECODE_W-1:0] out_valid_d;
  wk_uop_t [DECODE_W-1:0] out_uop_q;
  wk_br_mask_t [DECODE_W-1:0] out_mask_q;  // br_mask, cleared by resolutions while held
  wk_br_mask_t [DECODE_W-1:0] out_mask_d;
  logic out_mask_en;

  always_comb begin
    if (kill) out_valid_d = '0;
    else if (fire_r1) out_valid_d = dec_ren_valid_i;
    else if (dis_ren_ready_i) out_valid_d = '0;
    else out_valid_d = out_valid_q;
  end

  always_comb begin
    out_mask_en = fire_r1 || exu_br_update_i.valid;
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      out_mask_d[k] = fire_r1 ? uop_r1[k].br_mask : (out_mask_q[k] & ~resolve_oh);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= '0;
    else out_valid_q <= out_valid_d;
  end

  always_ff @(posedge clk_i) begin
    if (fire_r1) out_uop_q <= uop_r1;
    if (out_mask_en) out_mask_q <= out_mask_d;
  end

  assign ren_dis_valid_o = out_valid_q;
  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      ren_dis_uop_o[k] = out_uop_q[k];
      ren_dis_uop_o[k].br_mask = out_mask_q[k];
    end
  end

  // ---- Fields not used here: the decoder's placeholders for rename's fields, the rest of the
  // resolution and flush messages, the commit fields that only the ROB and LSU need, the
  // upper bits of a commit's register numbers (the registers of a file fit its width), and
  // the per-group allocation checks (implied by the room flags; the checkers use them).
  logic unused_inputs;
  assign unused_inputs = ^{exu_br_update_i, rob_flush_i, rob_ren_commit_i, ckpt_held,
                           int_ok_r1, fp_ok_r1, ckpt_ok_r1};

endmodule
