// wk_csr_buserr: the bus-error record of the custom CSRs wkbuserr and wkbuserraddr. Two
// sources: write-back errors of the bus interface (biu_*) and committed stores dropped at
// their drain after a refill error (lsu_*), each a one-cycle pulse. The first error since the
// last clear is recorded; a further one sets OVERFLOW; in one cycle the bus interface's error
// is recorded and the other counts as a further error. From the EX1 read of an op that writes
// wkbuserr (rd_write_i) until its write is applied (wr_valid_i, the cycle after its commit) or
// dropped, the record does not change: errors go to a deferred record, which is merged after
// the write (or in the cycle after the drop), so the write clears only what the op read. All
// updates take effect at the end of the cycle; reads (rd_addr_i) are combinational; pending_o
// (the bus-error interrupt: a recorded or deferred error) comes from a flop.
module wk_csr_buserr
  import wk_pkg::*;
  import wk_csr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Held CSR write: held from the cycle after EX1, applied at its commit
    input  logic                     wr_held_i,
    input  logic                     wr_valid_i,
    input  logic      [        11:0] wr_addr_i,
    input  wk_xlen_t                 wr_data_i,
    // Write-back errors from the bus interface
    input  logic                     biu_valid_i,
    input  logic      [         1:0] biu_resp_i,
    input  logic      [AXI_ID_W-1:0] biu_id_i,
    input  wk_paddr_t                biu_addr_i,
    // Committed store dropped at its drain (load-store unit)
    input  logic                     lsu_valid_i,
    input  wk_paddr_t                lsu_addr_i,
    // Read in EX1; rd_write_i: the op also writes rd_addr_i
    input  logic      [        11:0] rd_addr_i,
    input  logic                     rd_write_i,
    output logic                     rd_hit_o,
    output wk_xlen_t                 rd_data_o,
    // Error recorded or deferred: the bus-error interrupt
    output logic                     pending_o
);

  localparam int unsigned LINE_ADDR_W = PADDR_W - LINE_OFF_W;

  typedef struct packed {
    logic [1:0]             resp;
    logic [3:0]             id;
    logic [LINE_ADDR_W-1:0] line;
    logic                   drain;
  } buserr_rec_t;

  // Record (read as wkbuserr and wkbuserraddr)
  logic        buserr_pending_q;
  logic        buserr_overflow_q;
  buserr_rec_t buserr_rec_q;
  // Deferred record: errors between a wkbuserr write's read and its write
  logic        def_valid_q;
  logic        def_overflow_q;
  buserr_rec_t def_rec_q;
  logic        irq_q;

  // ---------------------------------------------------------------------------------------
  // The errors of this cycle
  // ---------------------------------------------------------------------------------------
  buserr_rec_t biu_rec;
  buserr_rec_t lsu_rec;
  buserr_rec_t new_rec;
  logic        new_any;
  logic        new_both;

  always_comb begin
    biu_rec.resp  = biu_resp_i;
    biu_rec.id    = biu_id_i;
    biu_rec.line  = biu_addr_i[PADDR_W-1:LINE_OFF_W];
    biu_rec.drain = 1'b0;
    lsu_rec.resp  = '0;
    lsu_rec.id    = '0;
    lsu_rec.line  = lsu_addr_i[PADDR_W-1:LINE_OFF_W];
    lsu_rec.drain = 1'b1;
  end

  assign new_any  = biu_valid_i || lsu_valid_i;
  assign new_both = biu_valid_i && lsu_valid_i;
  assign new_rec  = biu_valid_i ? biu_rec : lsu_rec;

  // ---------------------------------------------------------------------------------------
  // Deferral window and the clear
  // ---------------------------------------------------------------------------------------
  logic wr_buserr;
  logic hold;
  logic defer;
  logic buserr_clear;
  logic overflow_clear;
  logic pending_kept;
  logic overflow_kept;

  // The window opens with the op's read in EX1 and closes with its write or its drop; in the
  // write's cycle the clear is applied first and the deferred errors after it.
  assign wr_buserr = we_of(wr_valid_i, wr_addr_i, CSR_WKBUSERR);
  assign hold = (rd_write_i && (rd_addr_i == 12'(CSR_WKBUSERR)))
      || (wr_held_i && (wr_addr_i == 12'(CSR_WKBUSERR)));
  assign defer = hold && !wr_buserr;

  assign buserr_clear = wr_buserr && wr_data_i[WKBUSERR_PENDING_BIT];
  assign overflow_clear = wr_buserr
      && (wr_data_i[WKBUSERR_PENDING_BIT] || wr_data_i[WKBUSERR_OVERFLOW_BIT]);
  assign pending_kept = buserr_pending_q && !buserr_clear;
  assign overflow_kept = buserr_overflow_q && !overflow_clear;

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  // Sources of the record, oldest first: the deferred record, then this cycle's errors.
  logic        src_any;
  logic        src_more;
  buserr_rec_t src_rec;
  logic        pending_d;
  logic        overflow_d;
  logic        rec_load;
  logic        def_valid_d;
  logic        def_overflow_d;
  logic        def_load;

  assign src_any  = def_valid_q || new_any;
  assign src_more = def_overflow_q || (def_valid_q && new_any) || new_both;
  assign src_rec  = def_valid_q ? def_rec_q : new_rec;

  always_comb begin
    if (defer) begin
      pending_d      = buserr_pending_q;
      overflow_d     = buserr_overflow_q;
      rec_load       = 1'b0;
      def_valid_d    = def_valid_q || new_any;
      def_overflow_d = def_overflow_q || (def_valid_q && new_any) || new_both;
      def_load       = !def_valid_q && new_any;
    end else begin
      pending_d      = pending_kept || src_any;
      overflow_d     = overflow_kept || (pending_kept && src_any) || src_more;
      rec_load       = !pending_kept && src_any;
      def_valid_d    = 1'b0;
      def_overflow_d = 1'b0;
      def_load       = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buserr_pending_q  <= 1'b0;
      buserr_overflow_q <= 1'b0;
      buserr_rec_q      <= '0;
      def_valid_q       <= 1'b0;
      def_overflow_q    <= 1'b0;
      irq_q             <= 1'b0;
    end else begin
      buserr_pending_q  <= pending_d;
      buserr_overflow_q <= overflow_d;
      if (rec_load) buserr_rec_q <= src_rec;
      def_valid_q    <= def_valid_d;
      def_overflow_q <= def_overflow_d;
      irq_q          <= pending_d || def_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (def_load) def_rec_q <= new_rec;
  end

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  wk_xlen_t buserr_rd;

  always_comb begin
    buserr_rd = '0;
    buserr_rd[WKBUSERR_PENDING_BIT] = buserr_pending_q;
    buserr_rd[WKBUSERR_OVERFLOW_BIT] = buserr_overflow_q;
    buserr_rd[WKBUSERR_RESP_LSB+:2] = buserr_rec_q.resp;
    buserr_rd[WKBUSERR_ID_LSB+:4] = buserr_rec_q.id;
    buserr_rd[WKBUSERR_DRAIN_BIT] = buserr_rec_q.drain;
  end

  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    case (rd_addr_i)
      12'(CSR_WKBUSERR):     rd_data_o = buserr_rd;
      12'(CSR_WKBUSERRADDR): rd_data_o = 64'({buserr_rec_q.line, {LINE_OFF_W{1'b0}}});
      default:               rd_hit_o = 1'b0;
    endcase
  end

  assign pending_o = irq_q;

  // The offset within the line of the error addresses is not recorded.
  logic unused_offset;
  assign unused_offset = ^{biu_addr_i[LINE_OFF_W-1:0], lsu_addr_i[LINE_OFF_W-1:0]};

endmodule
