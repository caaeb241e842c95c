// wk_dc_wbuf: M4 stage and write buffer of the L1 data cache's access pipeline. M4 holds an
// accepted AMO (the AMO ALU computes the new word) or a walker's accepted A/D update (the old
// word is compared with the PTE the walk read; equal, the word with A and, if asked, D set is
// written, else nothing and DCW_CHANGED). The write buffer holds one word (set, way, word,
// data): loaded at M3 by an accepted store write or at M4 by an AMO or update, written into its
// bank in a cycle wb_go_i allows (wk_dc_data), and then pulses dc_lsu_done_o (an update's word
// reports to its walker instead). M4 is one cycle; the buffer holds its word until wb_go_i.
module wk_dc_wbuf
  import wk_pkg::*;
  import wk_dc_pkg::*;
#(
    parameter  int unsigned SETS = DC_SETS,
    parameter  int unsigned WAYS = wk_cfg_pkg::DCACHE_WAYS,
    localparam int unsigned SetW = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WayW = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // From M3: an accepted store write (its merged word), or an accepted AMO or A/D update
    input  logic                       st_load_i,       // store write into the buffer
    input  logic                       m4_load_i,       // AMO or update into M4
    input  logic                       m4_walk_i,       // ... an update of a walker
    input  logic        [DCW_ID_W-1:0] m4_walk_id_i,
    input  logic                       m4_walk_d_i,     // ... sets D as well as A
    input  logic        [    SetW-1:0] m3_set_i,
    input  logic        [    WayW-1:0] m3_way_i,        // the hit way
    input  logic        [         2:0] m3_word_i,
    input  logic        [        63:0] m3_merged_i,     // store bytes over the old word
    input  wk_xlen_t                   m3_old_i,        // old word (write buffer merged)
    input  wk_dc_req_t                 m3_req_i,        // operand, operation, size, SQ entry
    // M4 state and results
    output logic                       m4_valid_o,
    output logic                       m4_changed_o,    // an update's PTE differs: no write
    output logic        [DCW_ID_W-1:0] m4_walk_id_o,
    output wk_xlen_t                   m4_old_o,
    // Write buffer to the data banks
    output logic                       wb_valid_o,
    output logic        [    SetW-1:0] wb_set_o,
    output logic        [    WayW-1:0] wb_way_o,
    output logic        [         2:0] wb_word_o,
    output logic        [        63:0] wb_data_o,
    input  logic                       wb_go_i,         // written into its bank this cycle
    // Completion: of a store write or AMO to the LSU, of an update to its walker
    output wk_dc_done_t                dc_lsu_done_o,
    output logic                       wb_walk_done_o,
    output logic        [DCW_ID_W-1:0] wb_walk_id_o
);

  // ---- M4 register
  logic                    m4_valid_q;
  logic     [    SetW-1:0] m4_set_q;
  logic     [    WayW-1:0] m4_way_q;
  logic     [         2:0] m4_word_q;
  wk_xlen_t                m4_old_q;
  wk_xlen_t                m4_operand_q;
  wk_op_e                  m4_op_q;
  logic                    m4_wordop_q;
  logic                    m4_hi_q;
  logic                    m4_walk_q;  // an A/D update of a walker: compare and set, no AMO ALU
  logic     [DCW_ID_W-1:0] m4_walk_id_q;
  logic                    m4_walk_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) m4_valid_q <= 1'b0;
    else m4_valid_q <= m4_load_i;
  end

  always_ff @(posedge clk_i) begin
    if (m4_load_i) begin
      m4_walk_q <= m4_walk_i;
      m4_walk_id_q <= m4_walk_id_i;
      m4_walk_d_q <= m4_walk_d_i;
      m4_set_q <= m3_set_i;
      m4_way_q <= m3_way_i;
      m4_word_q <= m3_word_i;
      m4_old_q <= m3_old_i;
      m4_operand_q <= m3_req_i.wdata;
      m4_op_q <= m3_req_i.amo_op;
      m4_wordop_q <= (m3_req_i.size == 2'd2);
      m4_hi_q <= m3_req_i.vidx[2];
    end
  end

  // ---- M4: AMO ALU
  wk_xlen_t amo_new;

  wk_dc_amo u_amo (
      .op_i     (m4_op_q),
      .word_i   (m4_wordop_q),
      .hi_i     (m4_hi_q),
      .old_i    (m4_old_q),
      .operand_i(m4_operand_q),
      .new_o    (amo_new)
  );

  // ---- M4: A/D update of a walker: the PTE must still be the value the walk read (the same
  // valid leaf), else nothing is written and the walk starts again.
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  logic     walk_same;
  logic     m4_write;
  wk_xlen_t walk_new;

  assign walk_same = (m4_old_q == m4_operand_q);
  always_comb begin
    walk_new       = m4_old_q;
    walk_new[PteA] = 1'b1;
    if (m4_walk_d_q) walk_new[PteD] = 1'b1;
  end
  assign m4_write = m4_valid_q && (!m4_walk_q || walk_same);

  assign m4_valid_o = m4_valid_q;
  assign m4_changed_o = m4_valid_q && m4_walk_q && !walk_same;
  assign m4_walk_id_o = m4_walk_id_q;
  assign m4_old_o = m4_old_q;

  // ---- Write buffer
  logic                wb_valid_q;
  logic [    SetW-1:0] wb_set_q;
  logic [    WayW-1:0] wb_way_q;
  logic [         2:0] wb_word_q;
  logic [        63:0] wb_data_q;
  logic                wb_atomic_q;
  logic [SQ_IDX_W-1:0] wb_sq_idx_q;
  logic                wb_walk_q;  // the word is a walker's A/D update: no done pulse to the LSU
  logic [DCW_ID_W-1:0] wb_walk_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_valid_q <= 1'b0;
    else wb_valid_q <= st_load_i || m4_write || (wb_valid_q && !wb_go_i);
  end

  always_ff @(posedge clk_i) begin
    if (st_load_i) begin
      wb_set_q <= m3_set_i;
      wb_way_q <= m3_way_i;
      wb_word_q <= m3_word_i;
      wb_data_q <= m3_merged_i;
      wb_atomic_q <= m3_req_i.atomic;
      wb_sq_idx_q <= m3_req_i.sq_idx;
      wb_walk_q <= 1'b0;
      wb_walk_id_q <= '0;
    end else if (m4_write) begin
      wb_set_q <= m4_set_q;
      wb_way_q <= m4_way_q;
      wb_word_q <= m4_word_q;
      wb_data_q <= m4_walk_q ? walk_new : amo_new;
      wb_atomic_q <= 1'b1;
      wb_sq_idx_q <= '0;
      wb_walk_q <= m4_walk_q;
      wb_walk_id_q <= m4_walk_id_q;
    end
  end

  assign wb_valid_o = wb_valid_q;
  assign wb_set_o = wb_set_q;
  assign wb_way_o = wb_way_q;
  assign wb_word_o = wb_word_q;
  assign wb_data_o = wb_data_q;

  assign dc_lsu_done_o.valid = wb_valid_q && wb_go_i && !wb_walk_q;
  assign dc_lsu_done_o.atomic = wb_atomic_q;
  assign dc_lsu_done_o.sq_idx = wb_sq_idx_q;
  assign dc_lsu_done_o.wdata = wb_data_q;
  assign wb_walk_done_o = wb_valid_q && wb_go_i && wb_walk_q;
  assign wb_walk_id_o = wb_walk_id_q;

  // Fields of the M3 request that the pipeline itself decides on
  logic unused_req;
  assign unused_req = ^{m3_req_i.kind, m3_req_i.vidx, m3_req_i.be, m3_req_i.priv};

endmodule
