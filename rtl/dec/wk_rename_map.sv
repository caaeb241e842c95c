// wk_rename_map: rename map of one register file: speculative map, committed map, checkpoints.
// Flop arrays. map_o is the speculative map, read combinationally by rename (R1). At the edge:
// - ren_fire_i: the group's writes ren_we_i/ren_ldst_i/ren_pdst_i enter the speculative map
//   (the youngest slot wins), and each slot with ckpt_we_i stores the map as it is after that
//   slot into checkpoint ckpt_tag_i;
// - restore_i (mispredict): the speculative map takes checkpoint restore_tag_i;
// - flush_i (wins over both): the speculative map takes the committed map, including the
//   commits of this cycle;
// - cmt_we_i: commits write the committed map (the youngest slot wins).
// With ZERO_REG, entry 0 is the constant register 0 (integer x0) and is never written.
// Reset: entry i maps to register i in both maps. Checkpoint rows have no reset.
module wk_rename_map #(
    parameter  int unsigned NUM_PREGS = wk_cfg_pkg::INT_PREGS,           // registers of the file
    parameter  bit          ZERO_REG  = 1'b1,                            // entry 0 is constant 0
    parameter  int unsigned REN_W     = wk_cfg_pkg::DECODE_W,            // renamed ops per cycle
    parameter  int unsigned CMT_W     = wk_cfg_pkg::COMMIT_W,            // committed ops per cycle
    parameter  int unsigned CKPTS     = wk_cfg_pkg::BR_CHECKPOINTS,      // checkpoints
    localparam int unsigned PregW     = $clog2(NUM_PREGS),
    localparam int unsigned TagW      = (CKPTS > 1) ? $clog2(CKPTS) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Speculative map, read by rename
    output logic [     31:0][PregW-1:0] map_o,
    // Rename writes (R1)
    input  logic [REN_W-1:0]            ren_we_i,       // slot writes a destination
    input  logic [REN_W-1:0][      4:0] ren_ldst_i,
    input  logic [REN_W-1:0][PregW-1:0] ren_pdst_i,
    input  logic                        ren_fire_i,     // the group is renamed at this edge
    input  logic [REN_W-1:0]            ckpt_we_i,      // slot takes a checkpoint
    input  logic [REN_W-1:0][ TagW-1:0] ckpt_tag_i,
    // Recovery
    input  logic                        restore_i,      // mispredict
    input  logic [ TagW-1:0]            restore_tag_i,
    input  logic                        flush_i,
    // Commit
    input  logic [CMT_W-1:0]            cmt_we_i,
    input  logic [CMT_W-1:0][      4:0] cmt_ldst_i,
    input  logic [CMT_W-1:0][PregW-1:0] cmt_pdst_i
);

  if (NUM_PREGS <= 32 || REN_W < 1 || CMT_W < 1 || CKPTS < 1) begin : g_bad_param
    $error("wk_rename_map: need NUM_PREGS > 32 and REN_W, CMT_W, CKPTS >= 1");
  end

  localparam int unsigned FirstEntry = ZERO_REG ? 1 : 0;  // first stored entry

  // ---- State: entries FirstEntry..31 are stored; the views add the constant entry 0
  logic [PregW-1:0] spec_q[FirstEntry:31];  // speculative map
  logic [PregW-1:0] cmt_q[FirstEntry:31];  // committed map
  logic [PregW-1:0] ckpt_q[CKPTS][FirstEntry:31];  // checkpoint rows

  logic [31:0][PregW-1:0] spec_view;
  logic [31:0][PregW-1:0] cmt_view;
  logic [CKPTS-1:0][31:0][PregW-1:0] ckpt_view;
  always_comb begin
    spec_view = '0;
    cmt_view  = '0;
    ckpt_view = '0;
    for (int unsigned i = FirstEntry; i < 32; i++) begin
      spec_view[i] = spec_q[i];
      cmt_view[i]  = cmt_q[i];
      for (int unsigned t = 0; t < CKPTS; t++) ckpt_view[t][i] = ckpt_q[t][i];
    end
  end

  assign map_o = spec_view;

  // ---- Map after each slot of the group: after_slot[k][i] is entry i with slots 0..k applied.
  // The youngest writer of an entry wins, so a chain over the slots in order gives it.
  logic [REN_W-1:0][31:0][PregW-1:0] after_slot;
  always_comb begin
    for (int unsigned k = 0; k < REN_W; k++) begin
      if (k == 0) after_slot[k] = spec_view;
      else after_slot[k] = after_slot[k-1];
      for (int unsigned i = FirstEntry; i < 32; i++) begin
        if (ren_we_i[k] && (ren_ldst_i[k] == 5'(i))) after_slot[k][i] = ren_pdst_i[k];
      end
    end
  end

  // ---- Committed map after this cycle's commits
  logic [31:0][PregW-1:0] cmt_d;
  logic                   cmt_en;
  assign cmt_en = |cmt_we_i;
  always_comb begin
    cmt_d = cmt_view;
    for (int unsigned c = 0; c < CMT_W; c++) begin
      for (int unsigned i = FirstEntry; i < 32; i++) begin
        if (cmt_we_i[c] && (cmt_ldst_i[c] == 5'(i))) cmt_d[i] = cmt_pdst_i[c];
      end
    end
  end

  // ---- Speculative map next state
  logic [31:0][PregW-1:0] spec_d;
  logic                   spec_en;
  always_comb begin
    spec_en = flush_i || restore_i || ren_fire_i;
    if (flush_i) spec_d = cmt_d;
    else if (restore_i) spec_d = ckpt_view[restore_tag_i];
    else spec_d = after_slot[REN_W-1];
  end

  // ---- Checkpoint rows: row t takes the map after the slot that takes checkpoint t
  logic [CKPTS-1:0] ckpt_en;
  logic [31:0][PregW-1:0] ckpt_d[CKPTS];
  always_comb begin
    for (int unsigned t = 0; t < CKPTS; t++) begin
      ckpt_en[t] = 1'b0;
      ckpt_d[t]  = after_slot[0];
      for (int unsigned k = 0; k < REN_W; k++) begin
        if (ckpt_we_i[k] && (ckpt_tag_i[k] == TagW'(t))) begin
          ckpt_en[t] = ren_fire_i;
          ckpt_d[t]  = after_slot[k];
        end
      end
    end
  end

  // ---- Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = FirstEntry; i < 32; i++) begin
        spec_q[i] <= PregW'(i);
        cmt_q[i]  <= PregW'(i);
      end
    end else begin
      for (int unsigned i = FirstEntry; i < 32; i++) begin
        if (spec_en) spec_q[i] <= spec_d[i];
        if (cmt_en) cmt_q[i] <= cmt_d[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < CKPTS; t++) begin
      if (ckpt_en[t]) begin
        for (int unsigned i = FirstEntry; i < 32; i++) ckpt_q[t][i] <= ckpt_d[t][i];
      end
    end
  end

endmodule
