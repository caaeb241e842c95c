// wk_bpu_ittage: indirect target predictor of the prediction unit, a direct-mapped tagged
// target table indexed by the block start PC and the path history, for indirect jumps and
// indirect calls (never returns). Each word holds a valid bit, a partial tag and a target; a
// separate 2-bit confidence counter per word decides replacement. Latency: a lookup requested
// in P1 (hashes from the PC and path-history registers, RAM read) is registered at the end of
// P2 and resolved in P3 (tag compare, target, metadata for the FTQ). Training: a message
// accepted in cycle t is registered and written in t+1 (stage T) from its prediction-time
// metadata (confidence up on a correct hit, down on a wrong one, replacement of the target at
// zero confidence, allocation of a mispredicted jump over a zero-confidence word). An
// initialization sweep after reset clears every word (ITTAGE_ENTRIES cycles); no lookup and no
// training during it. P1 moves to P2 on p1_fire_i, P2 to P3 on p2_valid_i.
// doc/bpu.rst gives every rule.
module wk_bpu_ittage
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned ITTAGE_ENTRIES = wk_cfg_pkg::ITTAGE_ENTRIES,
    parameter int unsigned ITTAGE_TAG_W   = wk_cfg_pkg::ITTAGE_TAG_W
) (
    input  logic          clk_i,         // clock
    input  logic          rst_ni,        // asynchronous reset, active low
    // P1 lookup request and pipeline advance
    input  logic          p1_look_i,     // P1 block is an indirect jump or indirect call
    input  wk_vaddr_t     p1_pc_i,       // block start PC (pc_p1)
    input  wk_bpu_phist_t p1_phist_i,    // path history before the block
    input  logic          p1_fire_i,     // the P1 block moves to P2
    input  logic          p2_valid_i,    // the P2 block moves to P3
    // P3 result
    output logic          p3_look_o,     // the P3 block was looked up
    output logic          p3_hit_o,      // ... and hit a valid word with its tag
    output wk_vaddr_t     p3_target_o,   // the word's target
    output wk_bpu_meta_t  p3_meta_o,     // indirect fields (TAGE fields zero)
    // Training
    input  logic          train_fire_i,  // training message accepted this cycle
    input  wk_bpu_train_t train_i,
    // Status
    output logic          sweep_o        // initialization sweep in progress
);

  localparam int unsigned IdxW = $clog2(ITTAGE_ENTRIES);
  localparam int unsigned TagW = ITTAGE_TAG_W;
  localparam int unsigned WordW = 1 + TagW + PC_W;

  if ((ITTAGE_ENTRIES < 16) || (ITTAGE_ENTRIES > 2048) ||
      ((1 << IdxW) != ITTAGE_ENTRIES)) begin : g_bad_entries
    $error("wk_bpu_ittage: ITTAGE_ENTRIES must be a power of two from 16 to 2048");
  end
  if ((ITTAGE_TAG_W < 4) || (ITTAGE_TAG_W > 16) ||
      (FETCH_BLOCK_OFF_W + IdxW + ITTAGE_TAG_W > VADDR_W)) begin : g_bad_tag
    $error("wk_bpu_ittage: ITTAGE_TAG_W must be 4 to 16 and fit the PC above the index");
  end

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [ITC_CONF_W-1:0] conf_t;

  typedef struct packed {
    logic       valid;
    tag_t       tag;
    wk_bpu_pc_t target;  // PC[63:1]
  } word_t;

  // Index and tag (doc/bpu.rst, index and tag functions).
  function automatic idx_t itc_idx(wk_vaddr_t pc, wk_bpu_phist_t h);
    return idx_t'(bpu_fold(pc, IdxW) ^ bpu_hfold({(GHIST_W - PHIST_W)'(0), h}, PHIST_W, IdxW));
  endfunction

  // pc_tag is the PC field S[5+IdxW +: TagW].
  function automatic tag_t itc_tag(tag_t pc_tag, wk_bpu_phist_t h);
    return pc_tag ^ tag_t'(bpu_hfold({(GHIST_W - PHIST_W)'(0), h}, PHIST_W, TagW));
  endfunction

  // ==========================================================================================
  // Initialization sweep
  // ==========================================================================================
  logic sweep_q;
  idx_t sweep_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_idx_q <= '0;
    end else if (sweep_q) begin
      sweep_idx_q <= sweep_idx_q + 1'b1;
      if (sweep_idx_q == idx_t'(ITTAGE_ENTRIES - 1)) sweep_q <= 1'b0;
    end
  end

  assign sweep_o = sweep_q;

  // ==========================================================================================
  // P1 to P3
  // ==========================================================================================
  logic  look_p1;
  idx_t  idx_p1;
  tag_t  tag_p1;
  logic  look_p2_q;
  tag_t  tag_p2_q;
  word_t word_p2;
  conf_t conf_p2;
  logic  look_p3_q;
  tag_t  tag_p3_q;
  word_t word_p3_q;
  conf_t conf_p3_q;
  logic  hit_p3;

  assign look_p1 = p1_look_i && !sweep_q;
  assign idx_p1  = itc_idx(p1_pc_i, p1_phist_i);
  assign tag_p1  = itc_tag(p1_pc_i[FETCH_BLOCK_OFF_W+IdxW+:TagW], p1_phist_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_p2_q <= 1'b0;
      look_p3_q <= 1'b0;
    end else begin
      if (p1_fire_i) look_p2_q <= look_p1;
      if (p2_valid_i) look_p3_q <= look_p2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_fire_i && look_p1) tag_p2_q <= tag_p1;
    if (p2_valid_i && look_p2_q) begin
      tag_p3_q  <= tag_p2_q;
      word_p3_q <= word_p2;
      conf_p3_q <= conf_p2;
    end
  end

  assign hit_p3      = look_p3_q && word_p3_q.valid && (word_p3_q.tag == tag_p3_q);
  assign p3_look_o   = look_p3_q;
  assign p3_hit_o    = hit_p3;
  assign p3_target_o = {word_p3_q.target, 1'b0};

  always_comb begin
    p3_meta_o          = '0;
    p3_meta_o.itc_used = look_p3_q;
    p3_meta_o.itc_hit  = hit_p3;
    p3_meta_o.itc_conf = conf_p3_q;
  end

  // ==========================================================================================
  // T: training of a committed indirect jump or call that was looked up
  // ==========================================================================================
  logic          t_valid_q;
  wk_vaddr_t     t_pc_q;
  wk_bpu_phist_t t_phist_q;
  wk_bpu_meta_t  t_meta_q;
  wk_vaddr_t     t_target_q;
  logic          t_corr_q;
  logic          t_take;

  assign t_take = train_fire_i && train_i.meta.itc_used && train_i.br.br_valid &&
      train_i.br.taken && ((train_i.br.br_type == BR_IJUMP) ||
                           (train_i.br.br_type == BR_ICALL)) && !sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) t_valid_q <= 1'b0;
    else t_valid_q <= t_take;
  end

  always_ff @(posedge clk_i) begin
    if (t_take) begin
      t_pc_q     <= train_i.start_pc;
      t_phist_q  <= train_i.phist;
      t_meta_q   <= train_i.meta;
      t_target_q <= train_i.br.target;
      t_corr_q   <= train_i.corrected;
    end
  end

  idx_t  idx_t1;
  tag_t  tag_t1;
  logic  w_we;
  logic  c_we;
  conf_t c_data;

  assign idx_t1 = itc_idx(t_pc_q, t_phist_q);
  assign tag_t1 = itc_tag(t_pc_q[FETCH_BLOCK_OFF_W+IdxW+:TagW], t_phist_q);

  // The table of doc/bpu.rst: confidence up on a correct hit, down on a wrong target, and a
  // new target where the confidence has reached zero.
  always_comb begin
    w_we   = 1'b0;
    c_we   = 1'b0;
    c_data = '0;
    if (t_valid_q) begin
      if (t_meta_q.itc_hit && !t_corr_q) begin
        c_we   = 1'b1;
        c_data = (t_meta_q.itc_conf == '1) ? t_meta_q.itc_conf : t_meta_q.itc_conf + 1'b1;
      end else if (t_corr_q) begin
        c_we = 1'b1;
        if (t_meta_q.itc_conf == '0) w_we = 1'b1;
        else c_data = t_meta_q.itc_conf - 1'b1;
      end
    end
  end

  // ==========================================================================================
  // Table: target RAM and confidence RAM
  // ==========================================================================================
  logic  wr_en;
  idx_t  wr_idx;
  word_t wr_word;
  logic  wr_c_en;
  conf_t wr_c;

  assign wr_en   = sweep_q || w_we;
  assign wr_idx  = sweep_q ? sweep_idx_q : idx_t1;
  assign wr_word = sweep_q ? '0 : '{valid: 1'b1, tag: tag_t1, target: t_target_q[VADDR_W-1:1]};
  assign wr_c_en = sweep_q || c_we;
  assign wr_c    = sweep_q ? '0 : c_data;

  wk_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(ITTAGE_ENTRIES)
  ) u_word_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en),
      .waddr_i(wr_idx),
      .wdata_i(wr_word),
      .re_i   (look_p1),
      .raddr_i(idx_p1),
      .rdata_o(word_p2)
  );

  wk_ram_1r1w #(
      .WIDTH(ITC_CONF_W),
      .DEPTH(ITTAGE_ENTRIES)
  ) u_conf_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_c_en),
      .waddr_i(wr_idx),
      .wdata_i(wr_c),
      .re_i   (look_p1),
      .raddr_i(idx_p1),
      .rdata_o(conf_p2)
  );

  // Fields of the training message that the indirect table does not use.
  logic unused_train;
  assign unused_train = ^{
      train_i.br.br_off,
      train_i.br.br_rvc,
      train_i.br.alt,
      train_i.dir_valid,
      train_i.ctr,
      train_i.ghist,
      t_target_q[0],
      t_meta_q.itc_used,
      t_meta_q.tage_used,
      t_meta_q.tage_hit,
      t_meta_q.prov_valid,
      t_meta_q.prov,
      t_meta_q.prov_ctr,
      t_meta_q.alt_pred,
      t_meta_q.tage_pred,
      t_meta_q.tage_u
  };

endmodule
