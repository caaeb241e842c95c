// wk_csr_buserr: the bus-error record of the custom CSRs wkbuserr and wkbuserraddr. Two
// sources: write-back errors of the bus interface (biu_*) and committed stores dropped at
// their drain after a refill error (lsu_*), each a one-cycle pulse. The first error since the
// last clear is recorded; a further one sets OVERFLOW; in one cycle the bus interface's error
// is recorded and the other counts as a further error. A clearing write (wr_valid_i at
// commit) and an error in the same cycle: the error is recorded after the clear. All updates
// take effect at the end of the cycle; reads (rd_addr_i) are combinational; pending_o (the
// bus-error interrupt) comes from a flop.
module wk_csr_buserr
  import wk_pkg::*;
  import wk_csr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Held CSR write, applied at its commit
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
    // Read
    input  logic      [        11:0] rd_addr_i,
    output logic                     rd_hit_o,
    output wk_xlen_t                 rd_data_o,
    // Record pending: the bus-error interrupt
    output logic                     pending_o
);

  logic                        buserr_pending_q;
  logic                        buserr_overflow_q;
  logic [                 1:0] buserr_resp_q;
  logic [                 3:0] buserr_id_q;
  logic [PADDR_W-1:LINE_OFF_W] buserr_line_q;
  logic                        buserr_drain_q;

  logic                        buserr_clear;
  logic                        overflow_clear;
  logic                        pending_kept;
  logic                        overflow_kept;
  logic                        buserr_any;
  logic                        buserr_both;

  assign buserr_any = biu_valid_i || lsu_valid_i;
  assign buserr_both = biu_valid_i && lsu_valid_i;

  assign buserr_clear = we_of(
      wr_valid_i, wr_addr_i, CSR_WKBUSERR
  ) && wr_data_i[WKBUSERR_PENDING_BIT];
  assign overflow_clear = buserr_clear || (we_of(
      wr_valid_i, wr_addr_i, CSR_WKBUSERR
  ) && wr_data_i[WKBUSERR_OVERFLOW_BIT]);
  assign pending_kept = buserr_pending_q && !buserr_clear;
  assign overflow_kept = buserr_overflow_q && !overflow_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buserr_pending_q  <= 1'b0;
      buserr_overflow_q <= 1'b0;
      buserr_resp_q     <= '0;
      buserr_id_q       <= '0;
      buserr_line_q     <= '0;
      buserr_drain_q    <= 1'b0;
    end else begin
      buserr_pending_q  <= pending_kept || buserr_any;
      buserr_overflow_q <= overflow_kept || (buserr_any && pending_kept) || buserr_both;
      if (biu_valid_i && !pending_kept) begin
        buserr_resp_q  <= biu_resp_i;
        buserr_id_q    <= biu_id_i;
        buserr_line_q  <= biu_addr_i[PADDR_W-1:LINE_OFF_W];
        buserr_drain_q <= 1'b0;
      end else if (lsu_valid_i && !pending_kept) begin
        buserr_resp_q  <= '0;
        buserr_id_q    <= '0;
        buserr_line_q  <= lsu_addr_i[PADDR_W-1:LINE_OFF_W];
        buserr_drain_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  wk_xlen_t buserr_rd;

  always_comb begin
    buserr_rd = '0;
    buserr_rd[WKBUSERR_PENDING_BIT] = buserr_pending_q;
    buserr_rd[WKBUSERR_OVERFLOW_BIT] = buserr_overflow_q;
    buserr_rd[WKBUSERR_RESP_LSB+:2] = buserr_resp_q;
    buserr_rd[WKBUSERR_ID_LSB+:4] = buserr_id_q;
    buserr_rd[WKBUSERR_DRAIN_BIT] = buserr_drain_q;
  end

  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    case (rd_addr_i)
      12'(CSR_WKBUSERR):     rd_data_o = buserr_rd;
      12'(CSR_WKBUSERRADDR): rd_data_o = 64'({buserr_line_q, {LINE_OFF_W{1'b0}}});
      default:               rd_hit_o = 1'b0;
    endcase
  end

  assign pending_o = buserr_pending_q;

  // The offset within the line of the error addresses is not recorded.
  logic unused_offset;
  assign unused_offset = ^{biu_addr_i[LINE_OFF_W-1:0], lsu_addr_i[LINE_OFF_W-1:0]};

endmodule
