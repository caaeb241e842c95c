// wk_axi_cdc: AXI4 clock-domain crossing between the bus interface (core clock) and the AXI
// master port (AXI clock). One wk_cdc_fifo per channel: AW, W and AR toward the AXI clock, R
// and B back. The FIFOs' valid/ready sides are the AXI handshakes: AxVALID is a read-side
// valid that never depends on AxREADY and holds with its payload until taken.
// Latency: three to four destination-clock edges per crossing (three-stage pointer
// synchronizers of the reset handshake mode).
// Reset: every FIFO runs in wk_cdc_fifo's RST_HANDSHAKE mode. Its core side is reset by
// rst_biu_ni only (the bus reset domain, on the core clock), its AXI side by rst_axi_ni only
// (the AXI side's reset, AXI clock); each side learns of the other's reset through the
// handshake, empties itself at its own clock edges and refuses meanwhile, so no core-clock
// register is cleared by the AXI side's asynchronous reset. While rst_axi_ni is low every
// AXI VALID and READY output is low. The core reset does not reach the crossing: the bus
// interface, on the bus reset, finishes every transaction that it has started across a core
// reset, so the AXI side keeps its handshakes while the interconnect and the memory run on.
module wk_axi_cdc
  import wk_pkg::*;
#(
    parameter int unsigned AX_DEPTH = 4,  // AW and AR
    parameter int unsigned W_DEPTH  = 8,  // covers the pointer round trip for a four-beat burst
    parameter int unsigned R_DEPTH  = 8,
    parameter int unsigned B_DEPTH  = 4
) (
    input  logic               test_en_i,
    // Core clock side; rst_biu_ni: its reset (the bus reset domain), active low
    input  logic               clk_core_i,
    input  logic               rst_biu_ni,
    input  logic               biu_axi_aw_valid_i,
    output logic               axi_biu_aw_ready_o,
    input  wk_axi_ax_t         biu_axi_aw_i,
    input  logic               biu_axi_w_valid_i,
    output logic               axi_biu_w_ready_o,
    input  wk_axi_w_t          biu_axi_w_i,
    output logic               axi_biu_b_valid_o,
    input  logic               biu_axi_b_ready_i,
    output wk_axi_b_t          axi_biu_b_o,
    input  logic               biu_axi_ar_valid_i,
    output logic               axi_biu_ar_ready_o,
    input  wk_axi_ax_t         biu_axi_ar_i,
    output logic               axi_biu_r_valid_o,
    input  logic               biu_axi_r_ready_i,
    output wk_axi_r_t          axi_biu_r_o,
    // AXI clock side: the AXI4 master port; rst_axi_ni: its reset, active low
    input  logic               clk_axi_i,
    input  logic               rst_axi_ni,
    output logic       [  3:0] m_axi_awid,
    output logic       [ 55:0] m_axi_awaddr,
    output logic       [  7:0] m_axi_awlen,
    output logic       [  2:0] m_axi_awsize,
    output logic       [  1:0] m_axi_awburst,
    output logic               m_axi_awlock,
    output logic       [  3:0] m_axi_awcache,
    output logic       [  2:0] m_axi_awprot,
    output logic       [  3:0] m_axi_awqos,
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output logic       [127:0] m_axi_wdata,
    output logic       [ 15:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    input  logic       [  3:0] m_axi_bid,
    input  logic       [  1:0] m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    output logic       [  3:0] m_axi_arid,
    output logic       [ 55:0] m_axi_araddr,
    output logic       [  7:0] m_axi_arlen,
    output logic       [  2:0] m_axi_arsize,
    output logic       [  1:0] m_axi_arburst,
    output logic               m_axi_arlock,
    output logic       [  3:0] m_axi_arcache,
    output logic       [  2:0] m_axi_arprot,
    output logic       [  3:0] m_axi_arqos,
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    input  logic       [  3:0] m_axi_rid,
    input  logic       [127:0] m_axi_rdata,
    input  logic       [  1:0] m_axi_rresp,
    input  logic               m_axi_rlast,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready
);

  localparam int unsigned AX_W = $bits(wk_axi_ax_t);
  localparam int unsigned W_W = $bits(wk_axi_w_t);
  localparam int unsigned B_W = $bits(wk_axi_b_t);
  localparam int unsigned R_W = $bits(wk_axi_r_t);

  wk_axi_ax_t aw_axi;
  wk_axi_ax_t ar_axi;
  wk_axi_w_t  w_axi;
  wk_axi_b_t  b_axi;
  wk_axi_r_t  r_axi;

  // ---- Core to AXI: AW, W, AR -------------------------------------------------------------
  wk_cdc_fifo #(
      .WIDTH        (AX_W),
      .DEPTH        (AX_DEPTH),
      .RST_HANDSHAKE(1'b1)
  ) u_aw_fifo (
      .test_mode_i(test_en_i),
      .wr_clk_i   (clk_core_i),
      .wr_rst_ni  (rst_biu_ni),
      .wr_valid_i (biu_axi_aw_valid_i),
      .wr_ready_o (axi_biu_aw_ready_o),
      .wr_data_i  (biu_axi_aw_i),
      .rd_clk_i   (clk_axi_i),
      .rd_rst_ni  (rst_axi_ni),
      .rd_valid_o (m_axi_awvalid),
      .rd_ready_i (m_axi_awready),
      .rd_data_o  (aw_axi)
  );

  wk_cdc_fifo #(
      .WIDTH        (W_W),
      .DEPTH        (W_DEPTH),
      .RST_HANDSHAKE(1'b1)
  ) u_w_fifo (
      .test_mode_i(test_en_i),
      .wr_clk_i   (clk_core_i),
      .wr_rst_ni  (rst_biu_ni),
      .wr_valid_i (biu_axi_w_valid_i),
      .wr_ready_o (axi_biu_w_ready_o),
      .wr_data_i  (biu_axi_w_i),
      .rd_clk_i   (clk_axi_i),
      .rd_rst_ni  (rst_axi_ni),
      .rd_valid_o (m_axi_wvalid),
      .rd_ready_i (m_axi_wready),
      .rd_data_o  (w_axi)
  );

  wk_cdc_fifo #(
      .WIDTH        (AX_W),
      .DEPTH        (AX_DEPTH),
      .RST_HANDSHAKE(1'b1)
  ) u_ar_fifo (
      .test_mode_i(test_en_i),
      .wr_clk_i   (clk_core_i),
      .wr_rst_ni  (rst_biu_ni),
      .wr_valid_i (biu_axi_ar_valid_i),
      .wr_ready_o (axi_biu_ar_ready_o),
      .wr_data_i  (biu_axi_ar_i),
      .rd_clk_i   (clk_axi_i),
      .rd_rst_ni  (rst_axi_ni),
      .rd_valid_o (m_axi_arvalid),
      .rd_ready_i (m_axi_arready),
      .rd_data_o  (ar_axi)
  );

  // ---- AXI to core: B, R ------------------------------------------------------------------
  assign b_axi.id   = m_axi_bid;
  assign b_axi.resp = wk_axi_resp_e'(m_axi_bresp);
  assign r_axi.id   = m_axi_rid;
  assign r_axi.data = m_axi_rdata;
  assign r_axi.resp = wk_axi_resp_e'(m_axi_rresp);
  assign r_axi.last = m_axi_rlast;

  wk_cdc_fifo #(
      .WIDTH        (B_W),
      .DEPTH        (B_DEPTH),
      .RST_HANDSHAKE(1'b1)
  ) u_b_fifo (
      .test_mode_i(test_en_i),
      .wr_clk_i   (clk_axi_i),
      .wr_rst_ni  (rst_axi_ni),
      .wr_valid_i (m_axi_bvalid),
      .wr_ready_o (m_axi_bready),
      .wr_data_i  (b_axi),
      .rd_clk_i   (clk_core_i),
      .rd_rst_ni  (rst_biu_ni),
      .rd_valid_o (axi_biu_b_valid_o),
      .rd_ready_i (biu_axi_b_ready_i),
      .rd_data_o  (axi_biu_b_o)
  );

  wk_cdc_fifo #(
      .WIDTH        (R_W),
      .DEPTH        (R_DEPTH),
      .RST_HANDSHAKE(1'b1)
  ) u_r_fifo (
      .test_mode_i(test_en_i),
      .wr_clk_i   (clk_axi_i),
      .wr_rst_ni  (rst_axi_ni),
      .wr_valid_i (m_axi_rvalid),
      .wr_ready_o (m_axi_rready),
      .wr_data_i  (r_axi),
      .rd_clk_i   (clk_core_i),
      .rd_rst_ni  (rst_biu_ni),
      .rd_valid_o (axi_biu_r_valid_o),
      .rd_ready_i (biu_axi_r_ready_i),
      .rd_data_o  (axi_biu_r_o)
  );

  // ---- AXI port fields --------------------------------------------------------------------
  assign m_axi_awid = aw_axi.id;
  assign m_axi_awaddr = aw_axi.addr;
  assign m_axi_awlen = aw_axi.len;
  assign m_axi_awsize = aw_axi.size;
  assign m_axi_awburst = aw_axi.burst;
  assign m_axi_awlock = aw_axi.lock;
  assign m_axi_awcache = aw_axi.cache;
  assign m_axi_awprot = aw_axi.prot;
  assign m_axi_awqos = aw_axi.qos;
  assign m_axi_wdata = w_axi.data;
  assign m_axi_wstrb = w_axi.strb;
  assign m_axi_wlast = w_axi.last;
  assign m_axi_arid = ar_axi.id;
  assign m_axi_araddr = ar_axi.addr;
  assign m_axi_arlen = ar_axi.len;
  assign m_axi_arsize = ar_axi.size;
  assign m_axi_arburst = ar_axi.burst;
  assign m_axi_arlock = ar_axi.lock;
  assign m_axi_arcache = ar_axi.cache;
  assign m_axi_arprot = ar_axi.prot;
  assign m_axi_arqos = ar_axi.qos;

endmodule
