// AXI memory agent self-test: the master stimulus wk_axi_master_bfm drives the agent (with
// its bound protocol checker) through random reads, writes, narrow and device accesses and
// error windows under the agent's random latency and backpressure. Passes when every check
// of the stimulus holds, the agent ends idle with every request answered exactly once, and
// no assertion fired. +bfm_fault plants a fault that must make it fail.
module wk_axi_agent_selftest_tb;
  timeunit 1ns; timeprecision 1ps;
  localparam int unsigned IdW = 4;
  localparam int unsigned AddrW = 56;
  localparam int unsigned DataW = 128;
  localparam int unsigned TimeoutCycles = 2_000_000;

  logic clk;
  logic rst_n;
  logic done;
  int unsigned errors;
  logic idle;
  logic balanced;

  logic [IdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [DataW-1:0] wdata;
  logic [DataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [IdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [IdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [IdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  initial begin
    clk = 1'b0;
    forever #2.5 clk = ~clk;
  end

  // Reset falls just after time zero so that every asynchronous reset sees an edge.
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  wk_axi_master_bfm #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .DataW(DataW)
  ) u_bfm (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done),
      .errors_o(errors),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready)
  );

  wk_axi_mem_agent #(
      .IdW(IdW),
      .AddrW(AddrW),
      .DataW(DataW),
      .Stream(1)
  ) u_axi_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .drain_i(1'b0),
      .idle_o(idle),
      .balanced_o(balanced),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready)
  );

  initial begin
    int unsigned n;
    n = 0;
    // The stimulus clears done_o at time zero and starts after the reset.
    repeat (20) @(posedge clk);
    while (!done && n < TimeoutCycles) begin
      @(posedge clk);
      n++;
    end
    repeat (4) @(posedge clk);
    u_axi_mem.report();
    if (!done) $fatal(1, "[axi selftest] FAIL time-out");
    if (errors != 0) $fatal(1, "[axi selftest] FAIL %0d check(s) failed", errors);
    if (!idle || !balanced) $fatal(1, "[axi selftest] FAIL agent not idle or unbalanced");
    $display("[axi selftest] PASS");
    $finish;
  end
endmodule
