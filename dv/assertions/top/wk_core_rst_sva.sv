// wk_core_rst_sva: checker of wk_core's reset domains on the core clock (doc/integration.rst,
// Resets), bound into wk_core. The core, the bus interface with the core-clock side of the
// AXI crossing, and the Debug Module are three reset domains; every signal that one of them
// samples from another (requests and answers between the core and the bus interface, the
// bus interface's and the crossing's channels, which carry the core's requests, the window
// accesses and system bus answers into the Debug Module, the core's and the bus's resets
// where they are sampled as data) changes only in the time step of a rising edge of
// clk_core_i, except while rst_core_ni, rst_axi_ni and rst_dm_ni are all low (power-on: every
// domain enters reset at once) and in test mode. A payload is judged when its valid is high
// at the edge. The Debug Module's valids and hart-control outputs are judged by wk_dbg_dm_sva,
// its window ready and payloads here; the hart's reset state into the Debug Module is the
// reset port itself, through a synchronizer. Each failure names the interface and the signal
// (one wk_core_rst_edge_sva per signal).
module wk_core_rst_sva
  import wk_pkg::*;
  import wk_dbg_pkg::*;
#(
    parameter int unsigned N_WALK = 1
) (
    // Clock, reset ports and test mode of wk_core
    input logic clk_core_i,  // core clock, free-running
    input logic rst_core_ni,  // core reset port
    input logic rst_axi_ni,  // AXI reset port
    input logic rst_dm_ni,  // Debug Module reset port
    input logic test_en_i,  // scan mode: the checker accepts every change
    // Core to bus interface
    input logic rst_n,  // core reset, sampled as data by the bus domain
    input logic ic_biu_rd_valid,
    input wk_line_rd_req_t ic_biu_rd_req,
    input logic dc_biu_rd_valid,
    input wk_line_rd_req_t dc_biu_rd_req,
    input logic dc_biu_wr_valid,
    input wk_line_wr_req_t dc_biu_wr_req,
    input logic dc_biu_dev_valid,
    input wk_dev_req_t dc_biu_dev_req,
    input logic [N_WALK-1:0] mmu_biu_walk_valid,
    input wk_paddr_t [N_WALK-1:0] mmu_biu_walk_paddr,
    input logic pmu_biu_sba_hold,
    // Bus interface to core
    input logic biu_ic_rd_ready,
    input logic biu_ic_rd_valid,
    input wk_line_rd_beat_t biu_ic_rd_beat,
    input logic biu_dc_rd_ready,
    input logic biu_dc_rd_valid,
    input wk_line_rd_beat_t biu_dc_rd_beat,
    input logic biu_dc_wr_ready,
    input logic biu_dc_wr_valid,
    input wk_line_wr_rsp_t biu_dc_wr_rsp,
    input logic biu_dc_dev_ready,
    input logic biu_dc_dev_valid,
    input wk_dev_rsp_t biu_dc_dev_rsp,
    input logic [N_WALK-1:0] biu_mmu_walk_ready,
    input logic [N_WALK-1:0] biu_mmu_walk_valid,
    input wk_dev_rsp_t [N_WALK-1:0] biu_mmu_walk_rsp,
    input logic biu_csr_buserr_valid,
    input logic [1:0] biu_csr_buserr_resp,
    input logic [AXI_ID_W-1:0] biu_csr_buserr_id,
    input wk_paddr_t biu_csr_buserr_addr,
    input logic biu_pmu_idle,
    // Bus interface to axi crossing
    input logic biu_axi_aw_valid,
    input wk_axi_ax_t biu_axi_aw,
    input logic biu_axi_w_valid,
    input wk_axi_w_t biu_axi_w,
    input logic biu_axi_b_ready,
    input logic biu_axi_ar_valid,
    input wk_axi_ax_t biu_axi_ar,
    input logic biu_axi_r_ready,
    // Axi crossing to bus interface
    input logic axi_biu_aw_ready,
    input logic axi_biu_w_ready,
    input logic axi_biu_b_valid,
    input wk_axi_b_t axi_biu_b,
    input logic axi_biu_ar_ready,
    input logic axi_biu_r_valid,
    input wk_axi_r_t axi_biu_r,
    // Bus interface to debug module
    input logic rst_biu_n,  // bus reset, the Debug Module's window reset
    input logic biu_dm_win_dev_valid,
    input wk_dev_req_t biu_dm_win_dev_req,
    input logic biu_dm_win_line_valid,
    input wk_line_rd_req_t biu_dm_win_line_req,
    input logic biu_dm_sba_ready,
    input logic biu_dm_sba_valid,
    input wk_sba_rsp_t biu_dm_sba_rsp,
    // Debug Module to bus interface: what wk_dbg_dm_sva does not judge (its valids are judged
    // there)
    input logic dm_biu_win_dev_ready,
    input logic dm_biu_win_dev_rsp_valid,
    input wk_dev_rsp_t dm_biu_win_dev_rsp,
    input logic dm_biu_win_line_beat_valid,
    input wk_line_rd_beat_t dm_biu_win_line_beat,
    input logic dm_biu_sba_valid,
    input wk_dev_req_t dm_biu_sba_req
);

  localparam string IFC_CORE_BIU = "core to bus interface";
  localparam string IFC_BIU_CORE = "bus interface to core";
  localparam string IFC_BIU_AXI = "bus interface to AXI crossing";
  localparam string IFC_AXI_BIU = "AXI crossing to bus interface";
  localparam string IFC_BIU_DM = "bus interface to Debug Module";
  localparam string IFC_DM_BIU = "Debug Module to bus interface";

  initial begin
    if (N_WALK == 0) $fatal(1, "wk_core_rst_sva: N_WALK must be at least 1");
  end

  // Power-on (all three resets low) or scan mode: any change is allowed.
  logic exempt;
  assign exempt = test_en_i || (!rst_core_ni && !rst_axi_ni && !rst_dm_ni);

  // One watch per signal: its interface, its name, its qualifier (the valid of a payload).
  `define WK_RST_EDGE(ifc, sig, qual) \
    wk_core_rst_edge_sva #(.IFC(ifc), .NAME(`"sig`"), .WIDTH($bits(sig))) u_``sig ( \
        .clk_i(clk_core_i), .exempt_i(exempt), .qual_i(qual), .sig_i(sig));

  // Core to bus interface
  `WK_RST_EDGE(IFC_CORE_BIU, rst_n, 1'b1)
  `WK_RST_EDGE(IFC_CORE_BIU, ic_biu_rd_valid, 1'b1)
  `WK_RST_EDGE(IFC_CORE_BIU, ic_biu_rd_req, ic_biu_rd_valid)
  `WK_RST_EDGE(IFC_CORE_BIU, dc_biu_rd_valid, 1'b1)
  `WK_RST_EDGE(IFC_CORE_BIU, dc_biu_rd_req, dc_biu_rd_valid)
  `WK_RST_EDGE(IFC_CORE_BIU, dc_biu_wr_valid, 1'b1)
  `WK_RST_EDGE(IFC_CORE_BIU, dc_biu_wr_req, dc_biu_wr_valid)
  `WK_RST_EDGE(IFC_CORE_BIU, dc_biu_dev_valid, 1'b1)
  `WK_RST_EDGE(IFC_CORE_BIU, dc_biu_dev_req, dc_biu_dev_valid)
  `WK_RST_EDGE(IFC_CORE_BIU, mmu_biu_walk_valid, 1'b1)
  `WK_RST_EDGE(IFC_CORE_BIU, mmu_biu_walk_paddr, |mmu_biu_walk_valid)
  `WK_RST_EDGE(IFC_CORE_BIU, pmu_biu_sba_hold, 1'b1)

  // Bus interface to core
  `WK_RST_EDGE(IFC_BIU_CORE, biu_ic_rd_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_ic_rd_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_ic_rd_beat, biu_ic_rd_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_rd_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_rd_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_rd_beat, biu_dc_rd_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_wr_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_wr_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_wr_rsp, biu_dc_wr_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_dev_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_dev_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_dc_dev_rsp, biu_dc_dev_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_mmu_walk_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_mmu_walk_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_mmu_walk_rsp, |biu_mmu_walk_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_csr_buserr_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_csr_buserr_resp, biu_csr_buserr_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_csr_buserr_id, biu_csr_buserr_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_csr_buserr_addr, biu_csr_buserr_valid)
  `WK_RST_EDGE(IFC_BIU_CORE, biu_pmu_idle, 1'b1)

  // Bus interface to AXI crossing
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_aw_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_aw, biu_axi_aw_valid)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_w_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_w, biu_axi_w_valid)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_b_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_ar_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_ar, biu_axi_ar_valid)
  `WK_RST_EDGE(IFC_BIU_AXI, biu_axi_r_ready, 1'b1)

  // AXI crossing to bus interface
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_aw_ready, 1'b1)
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_w_ready, 1'b1)
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_b_valid, 1'b1)
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_b, axi_biu_b_valid)
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_ar_ready, 1'b1)
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_r_valid, 1'b1)
  `WK_RST_EDGE(IFC_AXI_BIU, axi_biu_r, axi_biu_r_valid)

  // Bus interface to Debug Module
  `WK_RST_EDGE(IFC_BIU_DM, rst_biu_n, 1'b1)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_win_dev_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_win_dev_req, biu_dm_win_dev_valid)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_win_line_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_win_line_req, biu_dm_win_line_valid)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_sba_ready, 1'b1)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_sba_valid, 1'b1)
  `WK_RST_EDGE(IFC_BIU_DM, biu_dm_sba_rsp, biu_dm_sba_valid)
  // Debug Module to bus interface
  `WK_RST_EDGE(IFC_DM_BIU, dm_biu_win_dev_ready, 1'b1)
  `WK_RST_EDGE(IFC_DM_BIU, dm_biu_win_dev_rsp, dm_biu_win_dev_rsp_valid)
  `WK_RST_EDGE(IFC_DM_BIU, dm_biu_win_line_beat, dm_biu_win_line_beat_valid)
  `WK_RST_EDGE(IFC_DM_BIU, dm_biu_sba_req, dm_biu_sba_valid)

  `undef WK_RST_EDGE

endmodule
