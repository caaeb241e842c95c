// wk_bpu_ittage: indirect target predictor of the prediction unit (ITTAGE-class), for indirect
// jumps and indirect calls (never returns). ITC_TABLES tagged tables, each direct-mapped and
// indexed by the block start PC and the youngest itc_hist_len(t) bits of the path history
// (table 0 the shortest). A word holds a valid bit, a partial tag and a target; a counter word
// per entry holds a 2-bit confidence and a 2-bit useful counter. The longest hitting table
// provides the target; the alternate (the next shorter hit, else the BTB target) decides the
// useful counter. Latency: a lookup requested in P1 (hashes from the PC and path-history
// registers, RAM reads) is registered at the end of P2 and resolved in P3 (tag compares,
// provider, target, metadata for the FTQ). Training: a message accepted in cycle t is
// registered and written in t+1 (stage T) from its prediction-time metadata (provider
// confidence and useful counter, target replacement at zero confidence, allocation above the
// provider on a mispredicted target, graceful aging of the useful counters). An initialization
// sweep after reset clears every word (ITTAGE_ENTRIES / ITC_TABLES cycles); no lookup and no
// training during it. P1 moves to P2 on p1_fire_i, P2 to P3 on p2_valid_i.
// doc/bpu.rst gives every rule.
module wk_bpu_ittage
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned ITTAGE_ENTRIES = wk_cfg_pkg::ITTAGE_ENTRIES,  // all tables
    parameter int unsigned ITTAGE_TAG_W   = wk_cfg_pkg::ITTAGE_TAG_W
) (
    input  logic          clk_i,            // clock
    input  logic          rst_ni,           // asynchronous reset, active low
    // P1 lookup request and pipeline advance
    input  logic          p1_look_i,        // P1 block is an indirect jump or indirect call
    input  wk_vaddr_t     p1_pc_i,          // block start PC (pc_p1)
    input  wk_bpu_phist_t p1_phist_i,       // path history before the block
    input  logic          p1_fire_i,        // the P1 block moves to P2
    input  logic          p2_valid_i,       // the P2 block moves to P3
    // P3 result
    input  wk_vaddr_t     p3_btb_target_i,  // the P3 block's BTB target (the base prediction)
    output logic          p3_look_o,        // the P3 block was looked up
    output logic          p3_hit_o,         // ... and a table hit (a provider exists)
    output wk_vaddr_t     p3_target_o,      // the provider's target
    output wk_bpu_meta_t  p3_meta_o,        // indirect fields (TAGE fields zero)
    // Training
    input  logic          train_fire_i,     // training message accepted this cycle
    input  wk_bpu_train_t train_i,
    // Status
    output logic          sweep_o           // initialization sweep in progress
);

  localparam int unsigned NT = ITC_TABLES;
  localparam int unsigned TblEntries = ITTAGE_ENTRIES / NT;
  localparam int unsigned IdxW = (TblEntries > 1) ? $clog2(TblEntries) : 1;
  localparam int unsigned TagW = ITTAGE_TAG_W;
  localparam int unsigned WordW = 1 + TagW + PC_W;
  localparam int unsigned CtrW = ITC_U_W + ITC_CONF_W;

  if ((ITTAGE_ENTRIES < 16 * NT) || (ITTAGE_ENTRIES > 2048 * NT) || ((1 << $clog2(
          ITTAGE_ENTRIES
      )) != ITTAGE_ENTRIES)) begin : g_bad_entries
    $error("wk_bpu_ittage: ITTAGE_ENTRIES must be a power of two from 32 to 4096");
  end
  if ((ITTAGE_TAG_W < 4) || (ITTAGE_TAG_W > 16) ||
      (FETCH_BLOCK_OFF_W + IdxW + ITTAGE_TAG_W > VADDR_W)) begin : g_bad_tag
    $error("wk_bpu_ittage: ITTAGE_TAG_W must be 4 to 16 and fit the PC above the index");
  end
  if ((NT != 2) || (itc_hist_len(NT - 1) != PHIST_W)) begin : g_bad_tables
    $error("wk_bpu_ittage: two tables, the longer one on the whole path history");
  end

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [ITC_CONF_W-1:0] conf_t;
  typedef logic [ITC_U_W-1:0] u_t;

  typedef struct packed {
    logic       valid;
    tag_t       tag;
    wk_bpu_pc_t target;  // PC[63:1]
  } word_t;

  typedef struct packed {
    u_t    u;
    conf_t conf;
  } ctr_t;

  // Index and tag of table t (doc/bpu.rst, index and tag functions).
  function automatic idx_t itc_idx(wk_vaddr_t pc, wk_bpu_phist_t h, int unsigned t);
    return idx_t'(bpu_fold(pc, IdxW) ^ bpu_pfold(h, itc_hist_len(t), IdxW));
  endfunction

  // pc_tag is the PC field S[5+IdxW +: TagW].
  function automatic tag_t itc_tag(tag_t pc_tag, wk_bpu_phist_t h, int unsigned t);
    return pc_tag ^ tag_t'(bpu_pfold(h, itc_hist_len(t), TagW)) ^
        (tag_t'(bpu_pfold(h, itc_hist_len(t), TagW - 1)) << 1);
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
      if (sweep_idx_q == idx_t'(TblEntries - 1)) sweep_q <= 1'b0;
    end
  end

  assign sweep_o = sweep_q;

  // ==========================================================================================
  // P1 to P3
  // ==========================================================================================
  logic           look_p1;
  idx_t  [NT-1:0] idx_p1;
  tag_t  [NT-1:0] tag_p1;
  logic           look_p2_q;
  tag_t  [NT-1:0] tag_p2_q;
  word_t          word_p2   [NT];
  ctr_t           ctr_p2    [NT];
  logic           look_p3_q;
  tag_t  [NT-1:0] tag_p3_q;
  word_t          word_p3_q [NT];
  ctr_t           ctr_p3_q  [NT];
  logic  [NT-1:0] hit_p3;

  assign look_p1 = p1_look_i && !sweep_q;

  for (genvar t = 0; t < NT; t++) begin : g_p1
    assign idx_p1[t] = itc_idx(p1_pc_i, p1_phist_i, t);
    assign tag_p1[t] = itc_tag(p1_pc_i[FETCH_BLOCK_OFF_W+IdxW+:TagW], p1_phist_i, t);
  end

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
    if (p2_valid_i && look_p2_q) tag_p3_q <= tag_p2_q;
  end

  for (genvar t = 0; t < NT; t++) begin : g_p3
    always_ff @(posedge clk_i) begin
      if (p2_valid_i && look_p2_q) begin
        word_p3_q[t] <= word_p2[t];
        ctr_p3_q[t]  <= ctr_p2[t];
      end
    end
    assign hit_p3[t] = look_p3_q && word_p3_q[t].valid && (word_p3_q[t].tag == tag_p3_q[t]);
  end

  // Provider: the longest hit. Alternate: table 0 when both hit, else the BTB target. With two
  // tables the selects are 2:1 muxes; the 63-bit compare of the alternate runs beside the
  // override compare of wk_bpu (the P3 path of doc/bpu.rst).
  wk_bpu_pc_t prov_target_p3;
  wk_bpu_pc_t alt_target_p3;

  assign prov_target_p3 = hit_p3[1] ? word_p3_q[1].target : word_p3_q[0].target;
  assign alt_target_p3  = (hit_p3[1] && hit_p3[0]) ? word_p3_q[0].target :
      p3_btb_target_i[VADDR_W-1:1];

  assign p3_look_o = look_p3_q;
  assign p3_hit_o = |hit_p3;
  assign p3_target_o = {prov_target_p3, 1'b0};

  always_comb begin
    p3_meta_o              = '0;
    p3_meta_o.itc_used     = look_p3_q;
    p3_meta_o.itc_hit      = hit_p3;
    p3_meta_o.itc_alt_diff = (|hit_p3) && (alt_target_p3 != prov_target_p3);
    for (int unsigned t = 0; t < NT; t++) begin
      p3_meta_o.itc_conf[t] = ctr_p3_q[t].conf;
      p3_meta_o.itc_u[t]    = ctr_p3_q[t].u;
    end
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

  idx_t [NT-1:0] idx_t1;
  tag_t [NT-1:0] tag_t1;
  logic [NT-1:0] w_we;  // word write (target replacement or allocation)
  logic [NT-1:0] c_we;  // counter write
  ctr_t [NT-1:0] c_data;
  logic          t_prov_valid;
  logic          t_prov;  // provider table (valid with t_prov_valid)
  logic [NT-1:0] t_cand;  // allocation candidates: the tables above the provider
  logic [NT-1:0] t_free;  // ... whose useful counter read zero
  logic [NT-1:0] t_alloc;  // one-hot: the lowest free candidate
  logic          t_alloc_any;
  logic          t_aging;

  for (genvar t = 0; t < NT; t++) begin : g_t_hash
    assign idx_t1[t] = itc_idx(t_pc_q, t_phist_q, t);
    assign tag_t1[t] = itc_tag(t_pc_q[FETCH_BLOCK_OFF_W+IdxW+:TagW], t_phist_q, t);
  end

  assign t_prov_valid = |t_meta_q.itc_hit;
  assign t_prov = t_meta_q.itc_hit[1];

  // Allocation on a mispredicted target when the provider is not the longest table.
  always_comb begin
    for (int unsigned t = 0; t < NT; t++) begin
      t_cand[t] = t_valid_q && t_corr_q && (!t_prov_valid || (t > 32'(t_prov)));
      t_free[t] = t_cand[t] && (t_meta_q.itc_u[t] == '0);
    end
  end

  assign t_alloc[0] = t_free[0];
  assign t_alloc[1] = t_free[1] && !t_free[0];
  assign t_alloc_any = |t_alloc;
  assign t_aging = (|t_cand) && !t_alloc_any;

  // The rules of doc/bpu.rst, indirect-table training.
  always_comb begin
    for (int unsigned t = 0; t < NT; t++) begin
      w_we[t]   = 1'b0;
      c_we[t]   = 1'b0;
      c_data[t] = '{u: t_meta_q.itc_u[t], conf: t_meta_q.itc_conf[t]};
      if (t_valid_q && t_prov_valid && (32'(t_prov) == t)) begin
        // Provider: confidence and useful counter up on a correct target (useful only when the
        // alternate would have been wrong), confidence down on a wrong one, and at zero
        // confidence the target is replaced.
        c_we[t] = 1'b1;
        if (!t_corr_q) begin
          if (t_meta_q.itc_conf[t] != '1) c_data[t].conf = t_meta_q.itc_conf[t] + 1'b1;
          if (t_meta_q.itc_alt_diff && (t_meta_q.itc_u[t] != '1)) begin
            c_data[t].u = t_meta_q.itc_u[t] + 1'b1;
          end
        end else if (t_meta_q.itc_conf[t] != '0) begin
          c_data[t].conf = t_meta_q.itc_conf[t] - 1'b1;
        end else begin
          w_we[t] = 1'b1;
        end
      end else if (t_alloc[t]) begin
        w_we[t]   = 1'b1;
        c_we[t]   = 1'b1;
        c_data[t] = '0;
      end else if (t_aging && t_cand[t]) begin
        c_we[t]     = 1'b1;
        c_data[t].u = t_meta_q.itc_u[t] - 1'b1;
      end
    end
  end

  // ==========================================================================================
  // Tables: target RAM and counter RAM of each
  // ==========================================================================================
  for (genvar t = 0; t < NT; t++) begin : g_tbl
    logic  wr_en;
    idx_t  wr_idx;
    word_t wr_word;
    logic  wr_c_en;
    ctr_t  wr_c;

    assign wr_en = sweep_q || w_we[t];
    assign wr_idx = sweep_q ? sweep_idx_q : idx_t1[t];
    assign wr_word = sweep_q ? '0 : '{
            valid: 1'b1,
            tag: tag_t1[t],
            target: t_target_q[VADDR_W-1:1]
        };
    assign wr_c_en = sweep_q || c_we[t];
    assign wr_c = sweep_q ? '0 : c_data[t];

    wk_ram_1r1w #(
        .WIDTH(WordW),
        .DEPTH(TblEntries)
    ) u_word_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_en),
        .waddr_i(wr_idx),
        .wdata_i(wr_word),
        .re_i   (look_p1),
        .raddr_i(idx_p1[t]),
        .rdata_o(word_p2[t])
    );

    wk_ram_1r1w #(
        .WIDTH(CtrW),
        .DEPTH(TblEntries)
    ) u_ctr_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_c_en),
        .waddr_i(wr_idx),
        .wdata_i(wr_c),
        .re_i   (look_p1),
        .raddr_i(idx_p1[t]),
        .rdata_o(ctr_p2[t])
    );
  end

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
      t_meta_q.tage_u,
      p3_btb_target_i[0]
  };

endmodule
