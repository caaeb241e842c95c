// wk_biu_rd: read side of the bus interface.
// Arbitrates the read requesters (device read, the Debug Module's system bus read, page-table
// walkers, D-cache and I-cache line fills) round-robin into the AR FIFO of the crossing, assigns
// each its fixed AXI ID, and routes the registered R beats back by ID with their line quarter
// index or byte lane.
// Latency: a granted request is written into the crossing's AR FIFO at the edge of its grant
// (the FIFO's entry is the AR register; its ready depends only on its own state, and the
// FIFO holds ARVALID and its payload stable on the AXI side); an R beat reaches its requester
// in the cycle it leaves the crossing (the R FIFO's output is read from its registered entry
// and synchronized pointer, so the route by ID is the only logic in front of the requester).
// The offer toward the FIFO may change while the FIFO is full. R is ready unless r_stall_i
// (the I-cache fill port is taken by a Debug Module window line); fill beats and responses
// have no ready and must be taken. One transaction per ID at a time.
// Core reset (core_reset_i, a bus-domain flop): no core requester is granted while it is high;
// an ID of a core requester outstanding then is orphaned: its beats are taken and not routed,
// and its requester is not granted until the last one. The system bus read is never orphaned.
module wk_biu_rd
  import wk_pkg::*;
  import wk_dbg_pkg::*;
#(
    parameter int unsigned N_WALK = wk_cfg_pkg::WALKERS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,                // bus reset
    input  logic                          core_reset_i,          // core side in reset
    // I-cache line reads
    input  logic                          ic_biu_rd_valid_i,
    output logic                          ic_biu_rd_ready_o,
    input  wk_line_rd_req_t               ic_biu_rd_req_i,
    output logic                          biu_ic_rd_valid_o,
    output wk_line_rd_beat_t              biu_ic_rd_beat_o,
    // D-cache line reads
    input  logic                          dc_biu_rd_valid_i,
    output logic                          dc_biu_rd_ready_o,
    input  wk_line_rd_req_t               dc_biu_rd_req_i,
    output logic                          biu_dc_rd_valid_o,
    output wk_line_rd_beat_t              biu_dc_rd_beat_o,
    // Device reads (the requester's we is low)
    input  logic                          dev_rd_valid_i,
    output logic                          dev_rd_ready_o,
    // The shared device request also carries the write fields, which the read side ignores.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_dev_req_t                   dev_rd_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          dev_rd_rsp_valid_o,
    output wk_dev_rsp_t                   dev_rd_rsp_o,
    // Debug Module system bus reads (the requester's we is low)
    input  logic                          sba_rd_valid_i,
    output logic                          sba_rd_ready_o,
    // The shared request also carries the write fields, which the read side ignores.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_dev_req_t                   sba_rd_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          sba_rd_rsp_valid_o,
    output wk_sba_rsp_t                   sba_rd_rsp_o,
    // Page-table walker PTE reads
    input  logic             [N_WALK-1:0] mmu_biu_walk_valid_i,
    output logic             [N_WALK-1:0] mmu_biu_walk_ready_o,
    input  wk_paddr_t        [N_WALK-1:0] mmu_biu_walk_paddr_i,
    output logic             [N_WALK-1:0] biu_mmu_walk_valid_o,
    output wk_dev_rsp_t      [N_WALK-1:0] biu_mmu_walk_rsp_o,
    // AXI AR and R channels, core clock side of the crossing
    output logic                          biu_axi_ar_valid_o,
    input  logic                          axi_biu_ar_ready_i,
    output wk_axi_ax_t                    biu_axi_ar_o,
    input  logic                          axi_biu_r_valid_i,
    output logic                          biu_axi_r_ready_o,
    input  wk_axi_r_t                     axi_biu_r_i,
    input  logic                          r_stall_i,             // take no R beat (register)
    // Status
    output logic                          rd_idle_o
);

  // Requester order at the arbiter
  localparam int unsigned SRC_DEV = 0;
  localparam int unsigned SRC_SBA = 1;
  localparam int unsigned SRC_WALK0 = 2;
  localparam int unsigned SRC_DC = N_WALK + 2;
  localparam int unsigned SRC_IC = N_WALK + 3;
  localparam int unsigned N_SRC = N_WALK + 4;
  localparam int unsigned N_ID = 16;
  // IDs of the core's requesters: every read ID but the Debug Module's system bus read
  localparam logic [N_ID-1:0] CORE_IDS = ~(N_ID'(1) << AXI_RID_SBA);

  localparam logic [7:0] LEN_LINE = 8'd3;
  localparam logic [2:0] SIZE_BEAT = 3'd4;
  localparam logic [2:0] SIZE_PTE = 3'd3;
  localparam logic [3:0] CACHE_PTE = 4'b0011;

  if (N_WALK < 1 || N_WALK > 2) begin : g_check_walk
    $error("wk_biu_rd: the AXI ID map has two walker IDs; N_WALK must be 1 or 2");
  end

  // ---- Arbitration ------------------------------------------------------------------------
  logic [N_SRC-1:0] src_valid;
  logic [N_SRC-1:0] src_gnt;
  wk_axi_ax_t [N_SRC-1:0] src_ax;
  logic ar_free;
  logic ar_load;
  wk_axi_ax_t ar_next;

  // A core requester waits while the core side is in reset and while its ID is orphaned (the
  // answer of a transaction issued before the reset is still owed).
  logic [N_ID-1:0] rd_orphan_q;
  logic [AXI_ID_W-1:0] dc_id;
  logic [AXI_ID_W-1:0] ic_id;
  logic core_go;
  assign dc_id   = AXI_RID_DMSHR0 + AXI_ID_W'(dc_biu_rd_req_i.mshr);
  assign ic_id   = AXI_RID_IMSHR0 + AXI_ID_W'(ic_biu_rd_req_i.mshr);
  assign core_go = !core_reset_i;

  always_comb begin : p_src_valid
    src_valid = '0;
    src_valid[SRC_DEV] = dev_rd_valid_i && core_go && !rd_orphan_q[AXI_RID_DEV];
    src_valid[SRC_SBA] = sba_rd_valid_i;
    src_valid[SRC_DC] = dc_biu_rd_valid_i && core_go && !rd_orphan_q[dc_id];
    src_valid[SRC_IC] = ic_biu_rd_valid_i && core_go && !rd_orphan_q[ic_id];
    for (int unsigned w = 0; w < N_WALK; w++) begin
      src_valid[SRC_WALK0+w] = mmu_biu_walk_valid_i[w] && core_go
          && !rd_orphan_q[AXI_RID_WALK0+AXI_ID_W'(w)];
    end
  end

  // AR payload of every requester
  always_comb begin : p_src_ax
    src_ax = '0;
    // Device read: exact address and size, device attributes
    src_ax[SRC_DEV].id = AXI_RID_DEV;
    src_ax[SRC_DEV].addr = dev_rd_req_i.paddr;
    src_ax[SRC_DEV].size = {1'b0, dev_rd_req_i.size};
    src_ax[SRC_DEV].burst = AXI_BURST_INCR;
    src_ax[SRC_DEV].cache = AXI_CACHE_DEVICE;
    src_ax[SRC_DEV].prot[AXI_PROT_PRIV_BIT] = dev_rd_req_i.priv;
    // System bus read of the Debug Module: as a device read (it does not look into the caches)
    src_ax[SRC_SBA].id = AXI_RID_SBA;
    src_ax[SRC_SBA].addr = sba_rd_req_i.paddr;
    src_ax[SRC_SBA].size = {1'b0, sba_rd_req_i.size};
    src_ax[SRC_SBA].burst = AXI_BURST_INCR;
    src_ax[SRC_SBA].cache = AXI_CACHE_DEVICE;
    src_ax[SRC_SBA].prot[AXI_PROT_PRIV_BIT] = sba_rd_req_i.priv;
    // Walkers: one 8-byte PTE, normal non-cacheable, privileged implicit access
    for (int unsigned w = 0; w < N_WALK; w++) begin
      src_ax[SRC_WALK0+w].id = AXI_RID_WALK0 + 4'(w);
      src_ax[SRC_WALK0+w].addr = {mmu_biu_walk_paddr_i[w][PADDR_W-1:3], 3'b000};
      src_ax[SRC_WALK0+w].size = SIZE_PTE;
      src_ax[SRC_WALK0+w].burst = AXI_BURST_INCR;
      src_ax[SRC_WALK0+w].cache = CACHE_PTE;
      src_ax[SRC_WALK0+w].prot[AXI_PROT_PRIV_BIT] = 1'b1;
    end
    // Line fills: critical 16-byte beat first, wrapping around the line
    src_ax[SRC_DC].id = AXI_RID_DMSHR0 + 4'(dc_biu_rd_req_i.mshr);
    src_ax[SRC_DC].addr = {dc_biu_rd_req_i.paddr[PADDR_W-1:4], 4'b0000};
    src_ax[SRC_DC].len = LEN_LINE;
    src_ax[SRC_DC].size = SIZE_BEAT;
    src_ax[SRC_DC].burst = AXI_BURST_WRAP;
    src_ax[SRC_DC].cache = AXI_CACHE_WB_ALLOC;
    src_ax[SRC_DC].prot[AXI_PROT_PRIV_BIT] = dc_biu_rd_req_i.priv;
    src_ax[SRC_DC].prot[AXI_PROT_INSTR_BIT] = dc_biu_rd_req_i.instr;
    src_ax[SRC_IC].id = AXI_RID_IMSHR0 + 4'(ic_biu_rd_req_i.mshr);
    src_ax[SRC_IC].addr = {ic_biu_rd_req_i.paddr[PADDR_W-1:4], 4'b0000};
    src_ax[SRC_IC].len = LEN_LINE;
    src_ax[SRC_IC].size = SIZE_BEAT;
    src_ax[SRC_IC].burst = AXI_BURST_WRAP;
    src_ax[SRC_IC].cache = AXI_CACHE_WB_ALLOC;
    src_ax[SRC_IC].prot[AXI_PROT_PRIV_BIT] = ic_biu_rd_req_i.priv;
    src_ax[SRC_IC].prot[AXI_PROT_INSTR_BIT] = ic_biu_rd_req_i.instr;
  end

  wk_arb_rr #(
      .N(N_SRC)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (src_valid),
      .accept_i(ar_load),
      .gnt_o   (src_gnt)
  );

  // The crossing's AR FIFO takes the granted request when it has room.
  assign ar_free = axi_biu_ar_ready_i;
  assign ar_load = ar_free && (|src_gnt);

  always_comb begin : p_ar_mux
    ar_next = '0;
    for (int unsigned s = 0; s < N_SRC; s++) begin
      if (src_gnt[s]) ar_next = ar_next | src_ax[s];
    end
  end

  assign dev_rd_ready_o = ar_free && src_gnt[SRC_DEV];
  assign sba_rd_ready_o = ar_free && src_gnt[SRC_SBA];
  assign dc_biu_rd_ready_o = ar_free && src_gnt[SRC_DC];
  assign ic_biu_rd_ready_o = ar_free && src_gnt[SRC_IC];
  for (genvar w = 0; w < N_WALK; w++) begin : g_walk_ready
    assign mmu_biu_walk_ready_o[w] = ar_free && src_gnt[SRC_WALK0+w];
  end

  // ---- AR offer to the crossing ------------------------------------------------------------
  assign biu_axi_ar_valid_o = |src_gnt;
  assign biu_axi_ar_o = ar_next;

  // ---- Per-ID state -----------------------------------------------------------------------
  // busy: a transaction of this ID is outstanding. beat: quarter index of the next beat of a
  // line fill. lane: byte offset of a device or PTE read within its beat.
  logic [N_ID-1:0] rd_busy_q;
  logic [N_ID-1:0][1:0] rd_beat_q;
  logic [N_ID-1:0][3:0] rd_lane_q;

  logic r_valid;
  wk_axi_r_t r_beat;
  logic [AXI_ID_W-1:0] load_id;
  logic [AXI_ID_W-1:0] rsp_id;

  assign load_id = ar_next.id;
  assign rsp_id  = r_beat.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rd_busy
    if (!rst_ni) begin
      rd_busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_ID; i++) begin
        if (ar_load && (load_id == AXI_ID_W'(i))) begin
          rd_busy_q[i] <= 1'b1;
        end else if (r_valid && r_beat.last && (rsp_id == AXI_ID_W'(i))) begin
          rd_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_rd_track
    for (int unsigned i = 0; i < N_ID; i++) begin
      if (ar_load && (load_id == AXI_ID_W'(i))) begin
        rd_beat_q[i] <= ar_next.addr[5:4];
        rd_lane_q[i] <= ar_next.addr[3:0];
      end else if (r_valid && (rsp_id == AXI_ID_W'(i))) begin
        rd_beat_q[i] <= rd_beat_q[i] + 2'd1;
      end
    end
  end

  // Orphaned IDs: outstanding while the core side is in reset; cleared by the last beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rd_orphan
    if (!rst_ni) begin
      rd_orphan_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_ID; i++) begin
        if (r_valid && r_beat.last && (rsp_id == AXI_ID_W'(i))) begin
          rd_orphan_q[i] <= 1'b0;
        end else if (core_reset_i && rd_busy_q[i] && CORE_IDS[i]) begin
          rd_orphan_q[i] <= 1'b1;
        end
      end
    end
  end

  // ---- R beat routing ----------------------------------------------------------------------
  // The crossing's R output is taken in the cycle it is valid: its payload is a registered FIFO
  // entry selected by the read pointer (a register), its valid a compare of registers, so the
  // ID decode and the per-ID beat counter below are the only logic before the requesters. While
  // r_stall_i (a register) is high no beat is taken: the beats wait in the crossing's FIFO.
  // A beat of a core requester's ID is taken and dropped while the core side is in reset or
  // the ID is orphaned: its requester was reset and never sees it.
  logic r_drop;
  logic r_route;
  assign biu_axi_r_ready_o = !r_stall_i;
  assign r_valid = axi_biu_r_valid_i && !r_stall_i;
  assign r_beat = axi_biu_r_i;
  assign r_drop = (core_reset_i || rd_orphan_q[rsp_id]) && CORE_IDS[rsp_id];
  assign r_route = r_valid && !r_drop;

  logic r_err;
  logic [XLEN-1:0] r_lane_data;
  assign r_err = r_beat.resp[1];  // SLVERR or DECERR

  // Byte lanes of a device or PTE read: the data sits at the address offset within the beat.
  always_comb begin : p_r_lane
    r_lane_data = XLEN'(r_beat.data >> {rd_lane_q[rsp_id], 3'b000});
  end

  always_comb begin : p_r_route
    biu_dc_rd_valid_o = r_route && (rsp_id < AXI_RID_IMSHR0);
    biu_dc_rd_beat_o.mshr = rsp_id[1:0];
    biu_dc_rd_beat_o.beat = rd_beat_q[rsp_id];
    biu_dc_rd_beat_o.data = r_beat.data;
    biu_dc_rd_beat_o.err = r_err;
    biu_dc_rd_beat_o.last = r_beat.last;

    biu_ic_rd_valid_o = r_route && (rsp_id >= AXI_RID_IMSHR0) && (rsp_id < AXI_RID_WALK0);
    biu_ic_rd_beat_o.mshr = {1'b0, rsp_id[0]};
    biu_ic_rd_beat_o.beat = rd_beat_q[rsp_id];
    biu_ic_rd_beat_o.data = r_beat.data;
    biu_ic_rd_beat_o.err = r_err;
    biu_ic_rd_beat_o.last = r_beat.last;

    for (int unsigned w = 0; w < N_WALK; w++) begin
      biu_mmu_walk_valid_o[w] = r_route && (rsp_id == AXI_RID_WALK0 + 4'(w));
      biu_mmu_walk_rsp_o[w].err = r_err;
      biu_mmu_walk_rsp_o[w].rdata = r_lane_data;
    end

    dev_rd_rsp_valid_o = r_route && (rsp_id == AXI_RID_DEV);
    dev_rd_rsp_o.err   = r_err;
    dev_rd_rsp_o.rdata = r_lane_data;

    sba_rd_rsp_valid_o = r_route && (rsp_id == AXI_RID_SBA);
    sba_rd_rsp_o.resp  = r_beat.resp;
    sba_rd_rsp_o.rdata = r_lane_data;
  end

  // A request in the AR FIFO has its ID busy from the edge it was written.
  assign rd_idle_o = !(|rd_busy_q);

endmodule
