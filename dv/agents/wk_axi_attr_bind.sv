// Binds the AXI attribute checker to the core's AXI master port in the top-level testbench.
bind wk_tb_top wk_axi_attr_sva #(
    .IdW  (IdW),
    .AddrW(AddrW)
) u_axi_attr_sva (
    .clk_i(clk_axi),
    .rst_ni(rst_axi_n),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .awlock(awlock),
    .awcache(awcache),
    .awprot(awprot),
    .awqos(awqos),
    .awvalid(awvalid),
    .awready(awready),
    .arid(arid),
    .araddr(araddr),
    .arlen(arlen),
    .arsize(arsize),
    .arburst(arburst),
    .arlock(arlock),
    .arcache(arcache),
    .arprot(arprot),
    .arqos(arqos),
    .arvalid(arvalid),
    .arready(arready)
);
