// wk_biu_wr: write side of the bus interface.
// One write engine takes a write-back line, a device write or a system bus write of the Debug
// Module (round-robin between the three),
// loads the AW output register in its first cycle and sends the W beats from the
// requester's payload, which stays stable until the requester's ready rises with the last
// beat: the line is never copied. B responses are registered and routed by ID; a write-back
// error is reported to the CSR file with the line address kept for that ID.
// Latency: AW one cycle after the engine starts; W beats one per cycle while W is ready.
// Core reset (core_reset_i, a bus-domain flop): no core requester starts while it is high; a
// burst of a core requester in progress then sends its remaining W beats with no strobe (the
// line buffer is the requester's, which was reset) and gives no ready; a core ID outstanding
// then is orphaned: its B is taken and not routed, and its requester waits for it. The system
// bus write is never cut or orphaned.
module wk_biu_wr
  import wk_pkg::*;
  import wk_dbg_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,                  // bus reset
    input  logic                           core_reset_i,            // core side in reset
    // D-cache write-back lines
    input  logic                           dc_biu_wr_valid_i,
    output logic                           dc_biu_wr_ready_o,
    input  wk_line_wr_req_t                dc_biu_wr_req_i,
    output logic                           biu_dc_wr_valid_o,
    output wk_line_wr_rsp_t                biu_dc_wr_rsp_o,
    // Device writes (the requester's we is high)
    input  logic                           dev_wr_valid_i,
    output logic                           dev_wr_ready_o,
    // The shared device request's direction bit is decoded by wk_biu, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_dev_req_t                    dev_wr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           dev_wr_rsp_valid_o,
    output wk_dev_rsp_t                    dev_wr_rsp_o,
    // Debug Module system bus writes (the requester's we is high)
    input  logic                           sba_wr_valid_i,
    output logic                           sba_wr_ready_o,
    // The shared request's direction bit is decoded by wk_biu, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_dev_req_t                    sba_wr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           sba_wr_rsp_valid_o,
    output wk_sba_rsp_t                    sba_wr_rsp_o,
    // Write-back error record to the CSR file
    output logic                           biu_csr_buserr_valid_o,
    output logic            [         1:0] biu_csr_buserr_resp_o,
    output logic            [AXI_ID_W-1:0] biu_csr_buserr_id_o,
    output wk_paddr_t                      biu_csr_buserr_addr_o,
    // AXI AW, W and B channels, core clock side of the crossing
    output logic                           biu_axi_aw_valid_o,
    input  logic                           axi_biu_aw_ready_i,
    output wk_axi_ax_t                     biu_axi_aw_o,
    output logic                           biu_axi_w_valid_o,
    input  logic                           axi_biu_w_ready_i,
    output wk_axi_w_t                      biu_axi_w_o,
    input  logic                           axi_biu_b_valid_i,
    output logic                           biu_axi_b_ready_o,
    input  wk_axi_b_t                      axi_biu_b_i,
    // Status
    output logic                           wr_idle_o
);

  localparam int unsigned SRC_WBB = 0;
  localparam int unsigned SRC_DEV = 1;
  localparam int unsigned SRC_SBA = 2;
  localparam int unsigned N_SRC = 3;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned N_WID = 4;
  localparam int unsigned BEATS = LINE_W / AXI_DATA_W;
  localparam logic [7:0] LEN_LINE = 8'(BEATS - 1);
  localparam logic [2:0] SIZE_BEAT = 3'd4;
  // IDs of the core's requesters: every write ID but the Debug Module's system bus write
  localparam logic [N_WID-1:0] CORE_WIDS = ~(N_WID'(1) << AXI_WID_SBA);

  if (wk_cfg_pkg::WBB_ENTRIES > 2) begin : g_check_wbb
    $error("wk_biu_wr: the AXI ID map has two write-back IDs; WBB_ENTRIES must be 1 or 2");
  end

  // ---- Engine state -----------------------------------------------------------------------
  logic active_q;  // a request is being sent
  logic [SRC_W-1:0] src_q;  // SRC_WBB, SRC_DEV or SRC_SBA
  logic [1:0] beat_q;  // next W beat of a line
  logic aw_valid_q;
  wk_axi_ax_t aw_q;
  logic w_valid_q;
  wk_axi_w_t w_q;

  logic [N_SRC-1:0] src_valid;
  logic [N_SRC-1:0] src_gnt;
  logic aw_free;
  logic w_free;
  logic start;
  logic w_load;
  logic w_load_last;
  wk_axi_ax_t aw_next;
  wk_axi_w_t w_next;

  // A core requester waits while the core side is in reset and while its ID is orphaned.
  logic [N_WID-1:0] wr_orphan_q;
  logic [1:0] wbb_wid;
  logic dev_go;
  logic wbb_go;
  assign wbb_wid = 2'(AXI_WID_WBB0) + 2'(dc_biu_wr_req_i.wbb);
  assign dev_go = !core_reset_i && !wr_orphan_q[2'(AXI_WID_DEV)];
  assign wbb_go = !core_reset_i && !wr_orphan_q[wbb_wid];
  assign src_valid = {sba_wr_valid_i, dev_wr_valid_i && dev_go, dc_biu_wr_valid_i && wbb_go};
  assign aw_free = !aw_valid_q || axi_biu_aw_ready_i;
  assign w_free = !w_valid_q || axi_biu_w_ready_i;
  // A new request starts when the engine is idle and the AW register can take it.
  assign start = !active_q && aw_free && (|src_gnt);

  wk_arb_rr #(
      .N(N_SRC)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (src_valid & {N_SRC{!active_q}}),
      .accept_i(start),
      .gnt_o   (src_gnt)
  );

  // Single-beat writes: the device write and the system bus write of the Debug Module share
  // the beat placement; gnt_req is the granted one (for AW), act_req the active one (for W).
  logic gnt_single;
  // The AW takes the address, size and privilege of gnt_req, the W beat the byte lane, size and
  // data of act_req.
  /* verilator lint_off UNUSEDSIGNAL */
  wk_dev_req_t gnt_req;
  wk_dev_req_t act_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SRC_W-1:0] gnt_src;
  assign gnt_single = src_gnt[SRC_DEV] || src_gnt[SRC_SBA];
  assign gnt_req = src_gnt[SRC_SBA] ? sba_wr_req_i : dev_wr_req_i;
  assign act_req = (src_q == SRC_W'(SRC_SBA)) ? sba_wr_req_i : dev_wr_req_i;
  assign gnt_src = src_gnt[SRC_SBA] ? SRC_W'(SRC_SBA)
                 : src_gnt[SRC_DEV] ? SRC_W'(SRC_DEV) : SRC_W'(SRC_WBB);

  // AW payload of the granted request
  always_comb begin : p_aw_next
    aw_next = '0;
    if (gnt_single) begin
      aw_next.id = src_gnt[SRC_SBA] ? AXI_WID_SBA : AXI_WID_DEV;
      aw_next.addr = gnt_req.paddr;
      aw_next.size = {1'b0, gnt_req.size};
      aw_next.burst = AXI_BURST_INCR;
      aw_next.cache = AXI_CACHE_DEVICE;
      aw_next.prot[AXI_PROT_PRIV_BIT] = gnt_req.priv;
    end else begin
      aw_next.id = AXI_WID_WBB0 + 4'(dc_biu_wr_req_i.wbb);
      aw_next.addr = {dc_biu_wr_req_i.paddr[PADDR_W-1:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
      aw_next.len = LEN_LINE;
      aw_next.size = SIZE_BEAT;
      aw_next.burst = AXI_BURST_INCR;
      aw_next.cache = AXI_CACHE_WB_ALLOC;
      aw_next.prot[AXI_PROT_PRIV_BIT] = 1'b1;
    end
  end

  // W beat from the active request's payload
  logic [3:0] dev_lane;
  logic [AXI_STRB_W-1:0] dev_strb;
  assign dev_lane = act_req.paddr[3:0];
  assign dev_strb = AXI_STRB_W'((16'h1 << (1 << act_req.size)) - 16'h1) << dev_lane;

  // A core requester's burst cut by a core reset: the rest of its beats carry no strobe.
  logic cut_q;
  logic cut;
  assign cut = (cut_q || core_reset_i) && (src_q != SRC_W'(SRC_SBA));

  always_comb begin : p_w_next
    w_next = '0;
    if (cut) begin
      w_next.last = (src_q != SRC_W'(SRC_WBB)) || (beat_q == 2'(BEATS - 1));
    end else if (src_q != SRC_W'(SRC_WBB)) begin
      w_next.data = AXI_DATA_W'(act_req.wdata) << {dev_lane, 3'b000};
      w_next.strb = dev_strb;
      w_next.last = 1'b1;
    end else begin
      w_next.data = dc_biu_wr_req_i.data[beat_q*AXI_DATA_W+:AXI_DATA_W];
      w_next.strb = '1;
      w_next.last = (beat_q == 2'(BEATS - 1));
    end
  end

  assign w_load = active_q && w_free;
  assign w_load_last = w_load && w_next.last;

  // The requester's ready rises with its last beat; its payload was stable until then.
  assign dc_biu_wr_ready_o = w_load_last && (src_q == SRC_W'(SRC_WBB)) && !cut;
  assign dev_wr_ready_o = w_load_last && (src_q == SRC_W'(SRC_DEV)) && !cut;
  assign sba_wr_ready_o = w_load_last && (src_q == SRC_W'(SRC_SBA));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_engine
    if (!rst_ni) begin
      active_q <= 1'b0;
      src_q <= '0;
      beat_q <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      src_q <= gnt_src;
      beat_q <= '0;
    end else if (w_load) begin
      active_q <= !w_next.last;
      beat_q   <= beat_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cut
    if (!rst_ni) begin
      cut_q <= 1'b0;
    end else if (start) begin
      cut_q <= 1'b0;
    end else if (active_q && core_reset_i) begin
      cut_q <= 1'b1;
    end
  end

  // ---- AW and W output registers ----------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_aw_valid
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= start;
    end
  end

  always_ff @(posedge clk_i) begin : p_aw_data
    if (start) aw_q <= aw_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_w_valid
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk_i) begin : p_w_data
    if (w_load) w_q <= w_next;
  end

  assign biu_axi_aw_valid_o = aw_valid_q;
  assign biu_axi_aw_o = aw_q;
  assign biu_axi_w_valid_o = w_valid_q;
  assign biu_axi_w_o = w_q;

  // ---- Per-ID state: outstanding writes and write-back line addresses ----------------------
  logic [N_WID-1:0] wr_busy_q;
  wk_paddr_t [wk_cfg_pkg::WBB_ENTRIES-1:0] wbb_addr_q;
  logic b_valid_q;
  wk_axi_b_t b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wr_busy
    if (!rst_ni) begin
      wr_busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_WID; i++) begin
        if (start && (aw_next.id == AXI_ID_W'(i))) begin
          wr_busy_q[i] <= 1'b1;
        end else if (b_valid_q && (b_q.id == AXI_ID_W'(i))) begin
          wr_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_wbb_addr
    for (int unsigned e = 0; e < wk_cfg_pkg::WBB_ENTRIES; e++) begin
      if (start && src_gnt[SRC_WBB] && (dc_biu_wr_req_i.wbb == WBB_IDX_W'(e))) begin
        wbb_addr_q[e] <= aw_next.addr;
      end
    end
  end

  // Orphaned IDs: outstanding while the core side is in reset; cleared by their B.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wr_orphan
    if (!rst_ni) begin
      wr_orphan_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_WID; i++) begin
        if (b_valid_q && (b_q.id == AXI_ID_W'(i))) begin
          wr_orphan_q[i] <= 1'b0;
        end else if (core_reset_i && wr_busy_q[i] && CORE_WIDS[i]) begin
          wr_orphan_q[i] <= 1'b1;
        end
      end
    end
  end

  // ---- B register and routing -------------------------------------------------------------
  assign biu_axi_b_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_b_valid
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi_biu_b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_b_data
    if (axi_biu_b_valid_i) b_q <= axi_biu_b_i;
  end

  // A B of a core requester's ID is dropped while the core side is in reset or the ID is
  // orphaned (a write-back error then is not recorded: the core's reset cleared the record).
  logic b_err;
  logic b_wbb;
  logic b_drop;
  logic b_route;
  assign b_err = b_q.resp[1];
  assign b_wbb = (b_q.id < AXI_WID_DEV);
  assign b_drop = (core_reset_i || wr_orphan_q[b_q.id[1:0]]) && CORE_WIDS[b_q.id[1:0]];
  assign b_route = b_valid_q && !b_drop;

  assign biu_dc_wr_valid_o = b_route && b_wbb;
  assign biu_dc_wr_rsp_o.wbb = WBB_IDX_W'(b_q.id);
  assign biu_dc_wr_rsp_o.err = b_err;
  assign biu_dc_wr_rsp_o.resp = b_q.resp;

  assign dev_wr_rsp_valid_o = b_route && (b_q.id == AXI_WID_DEV);
  assign dev_wr_rsp_o.err = b_err;
  assign dev_wr_rsp_o.rdata = '0;

  assign sba_wr_rsp_valid_o = b_route && (b_q.id == AXI_WID_SBA);
  assign sba_wr_rsp_o.resp = b_q.resp;
  assign sba_wr_rsp_o.rdata = '0;

  assign biu_csr_buserr_valid_o = b_route && b_wbb && b_err;
  assign biu_csr_buserr_resp_o = b_q.resp;
  assign biu_csr_buserr_id_o = b_q.id;
  assign biu_csr_buserr_addr_o = wbb_addr_q[WBB_IDX_W'(b_q.id)];

  assign wr_idle_o = !(|wr_busy_q) && !active_q && !aw_valid_q && !w_valid_q && !b_valid_q;

endmodule
