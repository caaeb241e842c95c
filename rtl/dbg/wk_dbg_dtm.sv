// wk_dbg_dtm: JTAG debug transport module (doc/debug.rst): the TAP controller, the IDCODE,
// DTMCS, DMI and BYPASS data registers in the TCK domain, and the Debug Module Interface
// across two wk_cdc_fifo (requests TCK to core clock, answers back), the only crossing.
// An Update-DR of DMI with op read or write sends one request tagged with a 3-bit request
// count; the core-clock side keeps the tags of the requests the DM accepted (the DM answers
// in order, one answer per request) and returns each answer with its tag, so that the TCK
// side takes only the answer of its outstanding access and drops answers of accesses
// abandoned by dmihardreset or Test-Logic-Reset. Busy (3) and failed (2) are sticky until
// dmireset. TDO and its enable come from falling-edge flops. A reset of either side empties
// both crossings through their reset handshake (wk_cdc_fifo RST_HANDSHAKE).
// Core-clock handshakes: dmi_req valid/ready (valid from the request crossing and a flop),
// dmi_rsp valid/ready (ready is the response crossing's wr_ready_o).
module wk_dbg_dtm
  import wk_pkg::*;
  import wk_dbg_pkg::*;
(
    input  logic        test_mode_i,      // scan mode: reset synchronizers bypassed
    // JTAG, TCK domain
    input  logic        tck_i,            // test clock
    input  logic        tms_i,            // test mode select
    input  logic        tdi_i,            // test data in
    input  logic        trst_ni,          // asynchronous, active low
    output logic        tdo_o,            // changes on the falling TCK edge
    output logic        tdo_en_o,         // Shift-IR or Shift-DR
    // Core clock side of the DMI crossing
    input  logic        clk_i,            // core clock, free-running
    input  logic        rst_ni,           // Debug Module reset (wk_rst_gen)
    output logic        dmi_req_valid_o,  // request to the DM
    input  logic        dmi_req_ready_i,  // the DM takes it
    output wk_dmi_req_t dmi_req_o,        // address, data, op
    input  logic        dmi_rsp_valid_i,  // answer from the DM, in request order
    output logic        dmi_rsp_ready_o,  // the response crossing takes it
    input  wk_dmi_rsp_t dmi_rsp_i         // result and read data
);

  // ---- Instructions, register lengths and DTMCS fields
  localparam int unsigned IrW = 5;
  localparam logic [IrW-1:0] IrIdcode = 5'h01;
  localparam logic [IrW-1:0] IrDtmcs = 5'h10;
  localparam logic [IrW-1:0] IrDmi = 5'h11;
  localparam int unsigned DmiOpW = 2;
  localparam int unsigned DmiW = DMI_ABITS + DMI_DATA_W + DmiOpW;  // 41
  localparam int unsigned Reg32W = 32;  // IDCODE and DTMCS
  localparam int unsigned TagW = 3;  // request tag: count of requests sent
  localparam int unsigned CdcDepth = 4;
  localparam int unsigned TagFifoDepth = 2;  // the DM holds at most one request and answer
  localparam logic [3:0] DtmcsVersion = 4'd1;  // 0.13 and 1.0
  localparam logic [2:0] DtmcsIdle = 3'd3;  // Run-Test/Idle cycles (doc/debug.rst)
  localparam int unsigned DtmcsDmiresetBit = 16;
  localparam int unsigned DtmcsHardresetBit = 17;

  // DMI status codes (dmi.op on capture, dtmcs.dmistat)
  typedef enum logic [1:0] {
    STAT_OK     = 2'd0,
    STAT_FAILED = 2'd2,
    STAT_BUSY   = 2'd3
  } dmi_stat_e;

  typedef struct packed {
    logic [TagW-1:0] tag;
    wk_dmi_req_t     req;
  } tag_req_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    wk_dmi_rsp_t     rsp;
  } tag_rsp_t;

  if (wk_cfg_pkg::DBG_IDCODE[0] != 1'b1) begin : g_bad_idcode
    $error("wk_dbg_dtm: wk_cfg_pkg::DBG_IDCODE bit 0 must be 1 (IEEE 1149.1)");
  end

  // ==========================================================================================
  // TAP controller
  // ==========================================================================================
  logic           tlr;
  logic           capture_dr;
  logic           shift_dr;
  logic           update_dr;
  logic           shift_ir;
  logic [IrW-1:0] ir;
  logic           tdo_ir;

  wk_dbg_tap #(
      .IR_W    (IrW),
      .IR_RESET(IrIdcode)
  ) u_tap (
      .tck_i       (tck_i),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .trst_ni     (trst_ni),
      .tlr_o       (tlr),
      .capture_dr_o(capture_dr),
      .shift_dr_o  (shift_dr),
      .update_dr_o (update_dr),
      .shift_ir_o  (shift_ir),
      .ir_o        (ir),
      .tdo_ir_o    (tdo_ir)
  );

  logic sel_idcode;
  logic sel_dtmcs;
  logic sel_dmi;
  logic sel_bypass;

  assign sel_idcode = (ir == IrIdcode);
  assign sel_dtmcs  = (ir == IrDtmcs);
  assign sel_dmi    = (ir == IrDmi);
  assign sel_bypass = !sel_idcode && !sel_dtmcs && !sel_dmi;

  // ==========================================================================================
  // DMI state (TCK domain)
  // ==========================================================================================
  logic                       req_wr_ready;  // request crossing has room
  logic                       req_push;
  tag_req_t                   req_wdata;
  logic                       rsp_rd_valid;  // an answer is at the response crossing
  tag_rsp_t                   rsp_rdata;

  dmi_stat_e                  stat_q;  // sticky status
  dmi_stat_e                  stat_d;
  logic                       pend_q;  // an access is outstanding
  logic                       pend_d;
  logic      [      TagW-1:0] tag_q;  // tag of the last request sent
  logic      [ DMI_ABITS-1:0] addr_q;  // address of the last request sent
  logic      [DMI_DATA_W-1:0] data_q;  // data of the last answer
  logic      [DMI_DATA_W-1:0] data_d;
  logic                       data_en;
  logic      [      DmiW-1:0] shift_q;  // shift register of every data register
  logic      [      DmiW-1:0] shift_d;

  logic                       rsp_take;  // the answer of the outstanding access arrives
  logic                       pend_live;  // still outstanding after this edge's answer
  logic      [DMI_DATA_W-1:0] data_now;  // last answer including one arriving now
  logic                       dmi_update;  // Update-DR of DMI
  logic                       dmi_capture;  // Capture-DR of DMI
  logic                       dtmcs_update;
  logic      [    DmiOpW-1:0] upd_op;
  logic                       upd_access;  // update with op read or write
  logic                       upd_refused;  // busy now: the update is not sent
  logic                       hard_reset;  // dmihardreset written

  assign rsp_take = rsp_rd_valid && pend_q && (rsp_rdata.tag == tag_q);
  assign pend_live = pend_q && !rsp_take;
  assign data_now = rsp_take ? rsp_rdata.rsp.data : data_q;

  assign dmi_update = update_dr && sel_dmi;
  assign dmi_capture = capture_dr && sel_dmi;
  assign dtmcs_update = update_dr && sel_dtmcs;
  assign hard_reset = dtmcs_update && shift_q[DtmcsHardresetBit];

  assign upd_op = shift_q[DmiOpW-1:0];
  assign upd_access = dmi_update && ((upd_op == DMI_OP_READ) || (upd_op == DMI_OP_WRITE));
  assign upd_refused = pend_live || !req_wr_ready;
  // A request goes out only with a clean status; a refused one sets busy below.
  assign req_push = upd_access && (stat_q == STAT_OK) && !upd_refused;

  assign req_wdata.tag = tag_q + TagW'(1);
  assign req_wdata.req.addr = shift_q[DmiW-1-:DMI_ABITS];
  assign req_wdata.req.data = shift_q[DmiOpW+:DMI_DATA_W];
  assign req_wdata.req.op = wk_dmi_op_e'(upd_op);

  // ---- Sticky status: failed answer, busy on an access or capture while outstanding;
  // dmireset and dmihardreset clear it.
  always_comb begin : p_stat_d
    stat_d = stat_q;
    if (rsp_take && (rsp_rdata.rsp.resp == DMI_RSP_FAILED) && (stat_q == STAT_OK)) begin
      stat_d = STAT_FAILED;
    end
    if ((dmi_capture && pend_live) || (upd_access && (stat_q == STAT_OK) && upd_refused)) begin
      stat_d = STAT_BUSY;
    end
    if (dtmcs_update && (shift_q[DtmcsDmiresetBit] || shift_q[DtmcsHardresetBit])) begin
      stat_d = STAT_OK;
    end
  end

  // ---- Outstanding access: set by a send, cleared by its answer or dmihardreset
  always_comb begin : p_pend_d
    pend_d = pend_live;
    if (req_push) pend_d = 1'b1;
    if (hard_reset) pend_d = 1'b0;
  end

  always_comb begin : p_data_d
    data_en = rsp_take || hard_reset;
    data_d  = hard_reset ? '0 : rsp_rdata.rsp.data;
  end

  // ---- Shift register: capture per instruction, shift TDI into the selected length's top
  always_comb begin : p_shift_d
    shift_d = shift_q;
    if (capture_dr) begin
      if (sel_dmi) begin
        shift_d = {addr_q, data_now, stat_d};
      end else if (sel_dtmcs) begin
        shift_d = DmiW'({
          11'd0, 3'd0, 1'b0, 1'b0, 1'b0, DtmcsIdle, stat_q, 6'(DMI_ABITS), DtmcsVersion
        });
      end else if (sel_idcode) begin
        shift_d = DmiW'(wk_cfg_pkg::DBG_IDCODE);
      end else begin
        shift_d = '0;
      end
    end else if (shift_dr) begin
      if (sel_dmi) shift_d = {tdi_i, shift_q[DmiW-1:1]};
      else if (sel_bypass) shift_d = DmiW'(tdi_i);
      else shift_d = DmiW'({tdi_i, shift_q[Reg32W-1:1]});
    end
  end

  // Every TCK-domain flop: trst_ni asynchronously, Test-Logic-Reset synchronously. The tag
  // counts on through Test-Logic-Reset so that an abandoned answer never matches a new one.
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      stat_q <= STAT_OK;
      pend_q <= 1'b0;
      tag_q  <= '0;
      addr_q <= '0;
      data_q <= '0;
    end else if (tlr) begin
      stat_q <= STAT_OK;
      pend_q <= 1'b0;
      addr_q <= '0;
      data_q <= '0;
    end else begin
      stat_q <= stat_d;
      pend_q <= pend_d;
      if (req_push) tag_q <= req_wdata.tag;
      if (req_push) addr_q <= req_wdata.req.addr;
      if (data_en) data_q <= data_d;
    end
  end

  // The shift register: written in Capture-DR and Shift-DR, cleared in Test-Logic-Reset.
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      shift_q <= '0;
    end else if (tlr) begin
      shift_q <= '0;
    end else if (capture_dr || shift_dr) begin
      shift_q <= shift_d;
    end
  end

  // ---- TDO: bit 0 of the shifting register, from a falling-edge flop
  logic tdo_q;
  logic tdo_en_q;

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= shift_ir ? tdo_ir : shift_q[0];
      tdo_en_q <= shift_ir || shift_dr;
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_en_o = tdo_en_q;

  // ==========================================================================================
  // Crossings: trst_ni and the DM's reset each clear only their own side of a crossing; the
  // other side learns of it by the crossing's reset handshake and empties itself at its own
  // clock edges, holding its valid and ready low, so neither reset reaches a register of the
  // other domain (the DM, the TCK-side DMI state) as data.
  // ==========================================================================================
  logic     req_rd_valid;  // core side: a request is waiting
  logic     req_rd_ready;
  tag_req_t req_rdata;
  logic     rsp_wr_ready;
  tag_rsp_t rsp_wdata;

  wk_cdc_fifo #(
      .WIDTH        ($bits(tag_req_t)),
      .DEPTH        (CdcDepth),
      .RST_HANDSHAKE(1'b1)
  ) u_req_cdc (
      .test_mode_i(test_mode_i),
      .wr_clk_i   (tck_i),
      .wr_rst_ni  (trst_ni),
      .wr_valid_i (req_push),
      .wr_ready_o (req_wr_ready),
      .wr_data_i  (req_wdata),
      .rd_clk_i   (clk_i),
      .rd_rst_ni  (rst_ni),
      .rd_valid_o (req_rd_valid),
      .rd_ready_i (req_rd_ready),
      .rd_data_o  (req_rdata)
  );

  wk_cdc_fifo #(
      .WIDTH        ($bits(tag_rsp_t)),
      .DEPTH        (CdcDepth),
      .RST_HANDSHAKE(1'b1)
  ) u_rsp_cdc (
      .test_mode_i(test_mode_i),
      .wr_clk_i   (clk_i),
      .wr_rst_ni  (rst_ni),
      .wr_valid_i (dmi_rsp_valid_i),
      .wr_ready_o (rsp_wr_ready),
      .wr_data_i  (rsp_wdata),
      .rd_clk_i   (tck_i),
      .rd_rst_ni  (trst_ni),
      .rd_valid_o (rsp_rd_valid),
      .rd_ready_i (1'b1),
      .rd_data_o  (rsp_rdata)
  );

  // ==========================================================================================
  // Core-clock side: tags of the requests the DM accepted, attached to its answers
  // ==========================================================================================
  logic                                  tag_full;
  logic                                  tag_push;
  logic                                  tag_pop;
  logic [                      TagW-1:0] tag_head;
  logic                                  tag_in_ready;
  logic                                  tag_out_valid;
  logic [$clog2(TagFifoDepth + 1) - 1:0] tag_count;
  logic                                  tag_empty;

  assign dmi_req_valid_o = req_rd_valid && !tag_full;
  assign dmi_req_o       = req_rdata.req;
  assign req_rd_ready    = dmi_req_ready_i && !tag_full;
  assign tag_push        = dmi_req_valid_o && dmi_req_ready_i;

  assign dmi_rsp_ready_o = rsp_wr_ready;
  assign tag_pop         = dmi_rsp_valid_i && rsp_wr_ready;
  assign rsp_wdata.tag   = tag_head;
  assign rsp_wdata.rsp   = dmi_rsp_i;

  wk_fifo #(
      .WIDTH(TagW),
      .DEPTH(TagFifoDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tag_push),
      .in_ready_o (tag_in_ready),
      .in_data_i  (req_rdata.tag),
      .out_valid_o(tag_out_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      .count_o    (tag_count),
      .empty_o    (tag_empty),
      .full_o     (tag_full)
  );

  // The tag FIFO's other status outputs: the DM answers only requests it took, so the FIFO
  // always holds the head's tag when an answer comes (dv/assertions/dbg checks it).
  logic unused_tag_status;
  assign unused_tag_status = ^{tag_in_ready, tag_out_valid, tag_count, tag_empty};

endmodule
