// wk_bpu_upd: L1-BTB update arbitration and bimodal training of the prediction unit.
// Each cycle one L1-BTB request is chosen and registered for the U stage of the next cycle,
// by priority: a resteer's BTB correction, the copy of a P4 L2-BTB hit, the promotion of a
// prefetch-buffer hit (dropped when one of the first two is present), the training message.
// The training message is accepted (train_ready_o) only when none of the first three is
// present; it is accepted even when it needs no L1-BTB request. Its bimodal update is
// registered and written in the next cycle.
// Combinational paths: fix_i, promo_valid_i and pfb_valid_i to train_ready_o.
module wk_bpu_upd
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned L2_WAY_W = 2
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Request sources
    input wk_bpu_fix_t fix_i,  // resteer BTB correction
    input logic promo_valid_i,  // P4 hit, not killed
    input wk_vaddr_t promo_pc_i,
    input wk_bpu_btb_data_t promo_data_i,
    input logic [L2_WAY_W-1:0] promo_way_i,
    input logic pfb_valid_i,  // P2 block predicted from the prefetch buffer, not killed
    input wk_vaddr_t pfb_pc_i,
    input wk_bpu_btb_data_t pfb_data_i,
    input logic [L2_WAY_W-1:0] pfb_way_i,  // L2-BTB way the entry was read from
    input logic train_valid_i,
    input wk_bpu_train_t train_i,
    output logic train_ready_o,
    // U-stage request (registered)
    output logic upd_valid_o,
    output wk_bpu_upd_kind_e upd_kind_o,
    output wk_vaddr_t upd_pc_o,
    output wk_bpu_btb_data_t upd_data_o,
    output logic upd_hint_valid_o,
    output logic [L2_WAY_W-1:0] upd_hint_way_o,
    // Bimodal write (registered)
    output logic bim_wr_valid_o,
    output wk_vaddr_t bim_wr_pc_o,
    output logic [1:0] bim_wr_ctr_o,
    input logic bim_busy_i  // bimodal initialization: drop writes
);

  logic fix_req;
  logic train_fire;
  logic train_write;
  logic train_alt;

  assign fix_req       = fix_i.valid && (fix_i.write || fix_i.inval);
  assign train_ready_o = !fix_req && !promo_valid_i && !pfb_valid_i;
  assign train_fire    = train_valid_i && train_ready_o;

  // The rules of doc/bpu.rst, "Training and BTB updates".
  assign train_write   = train_i.br.br_valid && train_i.br.taken && train_i.corrected;
  assign train_alt     = train_i.dir_valid && !train_i.br.taken && !train_i.br.alt;

  // ---- Request selection
  logic                            req_valid;
  wk_bpu_upd_kind_e                req_kind;
  wk_vaddr_t                       req_pc;
  wk_bpu_btb_data_t                req_data;
  logic                            req_hint_valid;
  logic             [L2_WAY_W-1:0] req_hint_way;

  always_comb begin
    req_valid = 1'b0;
    req_kind = UPD_WRITE;
    req_pc = train_i.start_pc;
    req_data = '{
        br_type: train_i.br.br_type,
        br_off: train_i.br.br_off,
        br_rvc: train_i.br.br_rvc,
        target: train_i.br.target[VADDR_W-1:1],
        alt: 1'b0
    };
    req_hint_valid = 1'b0;
    req_hint_way = promo_way_i;
    if (fix_req) begin
      req_valid = 1'b1;
      req_kind = fix_i.inval ? UPD_NONE : UPD_WRITE;
      req_pc = fix_i.start_pc;
      req_data = '{
          br_type: fix_i.br_type,
          br_off: fix_i.br_off,
          br_rvc: fix_i.br_rvc,
          target: fix_i.target[VADDR_W-1:1],
          alt: 1'b0
      };
    end else if (promo_valid_i) begin
      req_valid      = 1'b1;
      req_pc         = promo_pc_i;
      req_data       = promo_data_i;
      req_hint_valid = 1'b1;
    end else if (pfb_valid_i) begin
      req_valid      = 1'b1;
      req_pc         = pfb_pc_i;
      req_data       = pfb_data_i;
      req_hint_valid = 1'b1;
      req_hint_way   = pfb_way_i;
    end else if (train_fire && (train_write || train_alt)) begin
      req_valid = 1'b1;
      req_kind  = train_write ? UPD_WRITE : UPD_ALT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) upd_valid_o <= 1'b0;
    else upd_valid_o <= req_valid;
  end

  always_ff @(posedge clk_i) begin
    if (req_valid) begin
      upd_kind_o       <= req_kind;
      upd_pc_o         <= req_pc;
      upd_data_o       <= req_data;
      upd_hint_valid_o <= req_hint_valid;
      upd_hint_way_o   <= req_hint_way;
    end
  end

  // ---- Bimodal training: counter read at prediction, moved one step toward the outcome
  logic bim_fire;
  assign bim_fire = train_fire && train_i.dir_valid && !bim_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bim_wr_valid_o <= 1'b0;
    else bim_wr_valid_o <= bim_fire;
  end

  always_ff @(posedge clk_i) begin
    if (bim_fire) begin
      bim_wr_pc_o  <= train_i.start_pc;
      bim_wr_ctr_o <= bpu_ctr_update(train_i.ctr, train_i.br.taken);
    end
  end

  logic unused_target_bit;
  assign unused_target_bit = fix_i.target[0] ^ train_i.br.target[0];

  // The TAGE and indirect predictors train from these fields.
  logic unused_train_meta;
  assign unused_train_meta = ^{train_i.meta, train_i.ghist, train_i.phist};

endmodule
