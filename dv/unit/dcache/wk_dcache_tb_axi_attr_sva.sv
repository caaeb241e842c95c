// wk_dcache_tb_axi_attr_sva: the AXI handshake rules that the shared checker wk_axi4_sva has no
// ports for, at the AXI port of the D-cache unit test (AMBA AXI protocol specification,
// handshake process and signal stability): AxLOCK, AxCACHE, AxPROT and AxQOS stay stable with
// the rest of the address until AxREADY; out of reset no VALID or READY is unknown, and no
// control field of a transfer (ID, address, length, size, burst, WLAST, WSTRB, responses) is
// unknown while its VALID is high. Bound to wk_dcache_tb_axi_slave by wk_dcache_tb_axi_bind.
module wk_dcache_tb_axi_attr_sva #(
    parameter int unsigned IdW   = 4,
    parameter int unsigned AddrW = 56,
    parameter int unsigned DataW = 128
) (
    input logic               clk_i,
    input logic               rst_ni,
    // Write address channel
    input logic [    IdW-1:0] awid,
    input logic [  AddrW-1:0] awaddr,
    input logic [        7:0] awlen,
    input logic [        2:0] awsize,
    input logic [        1:0] awburst,
    input logic               awlock,
    input logic [        3:0] awcache,
    input logic [        2:0] awprot,
    input logic [        3:0] awqos,
    input logic               awvalid,
    input logic               awready,
    // Write data channel
    input logic [DataW/8-1:0] wstrb,
    input logic               wlast,
    input logic               wvalid,
    input logic               wready,
    // Write response channel
    input logic [    IdW-1:0] bid,
    input logic [        1:0] bresp,
    input logic               bvalid,
    input logic               bready,
    // Read address channel
    input logic [    IdW-1:0] arid,
    input logic [  AddrW-1:0] araddr,
    input logic [        7:0] arlen,
    input logic [        2:0] arsize,
    input logic [        1:0] arburst,
    input logic               arlock,
    input logic [        3:0] arcache,
    input logic [        2:0] arprot,
    input logic [        3:0] arqos,
    input logic               arvalid,
    input logic               arready,
    // Read data channel
    input logic [    IdW-1:0] rid,
    input logic [        1:0] rresp,
    input logic               rlast,
    input logic               rvalid,
    input logic               rready
);

  default clocking cb @(posedge clk_i);
  endclocking

  a_aw_attr_stable :
  assert property (disable iff (!rst_ni) awvalid && !awready |=> $stable(
      {awlock, awcache, awprot, awqos}
  ))
  else $error("AXI: AWLOCK, AWCACHE, AWPROT or AWQOS changed before AWREADY");
  a_ar_attr_stable :
  assert property (disable iff (!rst_ni) arvalid && !arready |=> $stable(
      {arlock, arcache, arprot, arqos}
  ))
  else $error("AXI: ARLOCK, ARCACHE, ARPROT or ARQOS changed before ARREADY");

  a_handshake_known :
  assert property (disable iff (!rst_ni) !$isunknown(
      {awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}
  ))
  else $error("AXI: a VALID or READY is unknown");
  a_aw_known :
  assert property (disable iff (!rst_ni) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("AXI: unknown write address field with AWVALID");
  a_w_known :
  assert property (disable iff (!rst_ni) wvalid |-> !$isunknown({wstrb, wlast}))
  else $error("AXI: unknown WSTRB or WLAST with WVALID");
  a_b_known :
  assert property (disable iff (!rst_ni) bvalid |-> !$isunknown({bid, bresp}))
  else $error("AXI: unknown BID or BRESP with BVALID");
  a_ar_known :
  assert property (disable iff (!rst_ni) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("AXI: unknown read address field with ARVALID");
  a_r_known :
  assert property (disable iff (!rst_ni) rvalid |-> !$isunknown({rid, rresp, rlast}))
  else $error("AXI: unknown RID, RRESP or RLAST with RVALID");

endmodule
