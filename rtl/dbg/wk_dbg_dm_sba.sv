// wk_dbg_dm_sba: system bus access of the Debug Module (doc/debug.rst): sbcs, sbaddress0-1,
// sbdata0-1 and the bus engine, a requester of the bus interface with one access at a time.
// A DMI access that starts a bus access (sbdata0 write, sbaddress0 write with sbreadonaddr,
// sbdata0 read with sbreadondata) latches address, size and write data into the request at
// its edge; the request is valid from the next cycle until ready, then the engine waits for
// the response (valid without ready). sbbusy is high from the starting edge until the
// response. Errors: DECERR 2, misaligned 3, unsupported size 4, SLVERR 7. Only rst_ni resets
// the engine: with dmactive low it finishes an access on the bus and drops its result.
// Bus reset: biu_dm_in_reset_i (the bus interface's reset through a synchronizer) high
// means the bus interface has forgotten every access. In each such cycle the engine ends the
// access it holds, requested or granted (valid and sbbusy low from the next edge, no response
// taken, sberror 7 unless the result is dropped), and an access that would start ends at
// once with sberror 7 and never raises the request.
module wk_dbg_dm_sba
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import wk_dbg_dm_pkg::*;
(
    input  logic        clk_i,               // core clock, free-running
    input  logic        rst_ni,              // Debug Module reset, synchronized
    input  logic        dm_clear_i,          // dmactive is 0: hold the reset values
    // DMI access and read data
    input  wk_dm_acc_t  acc_i,
    output wk_dm_word_t rdata_o,             // sbcs, sbaddress0-1, sbdata0-1; 0 otherwise
    // Bus interface
    output logic        dm_biu_sba_valid_o,  // request, held until ready
    input  logic        biu_dm_sba_ready_i,
    output wk_dev_req_t dm_biu_sba_req_o,
    input  logic        biu_dm_sba_valid_i,  // response, no ready
    input  wk_sba_rsp_t biu_dm_sba_rsp_i,
    input  logic        biu_dm_in_reset_i    // the bus interface is in reset (synchronized)
);

  localparam logic [2:0] SbVersion = 3'd1;
  localparam logic [2:0] SbAccessReset = 3'd2;  // 32 bits
  localparam logic [2:0] SbAccessMax = 3'd3;  // 64 bits: the widest supported
  localparam logic [1:0] AxiSlverr = 2'b10;
  localparam logic [1:0] AxiDecerr = 2'b11;
  localparam int unsigned AddrHiW = DM_SBASIZE - DMI_DATA_W;  // sbaddress1 bits

  if (DM_SBASIZE != PADDR_W) begin : g_bad_sbasize
    $error("wk_dbg_dm_sba: sbasize must be the physical address width");
  end

  typedef enum logic [1:0] {
    SB_IDLE = 2'd0,
    SB_REQ  = 2'd1,  // request valid, waiting for ready
    SB_WAIT = 2'd2   // accepted, waiting for the response
  } sb_state_e;

  // Bytes of an access of 2^size bytes, in the low bits.
  function automatic wk_xlen_t size_mask(logic [1:0] size);
    case (size)
      2'd0:    return 64'h0000_0000_0000_00FF;
      2'd1:    return 64'h0000_0000_0000_FFFF;
      2'd2:    return 64'h0000_0000_FFFF_FFFF;
      default: return '1;
    endcase
  endfunction

  // ---- Registers
  logic              busyerr_q;  // sbbusyerror
  wk_sberror_e       sberror_q;
  logic              readonaddr_q;
  logic        [2:0] access_q;  // sbaccess
  logic              autoinc_q;
  logic              readondata_q;
  wk_paddr_t         addr_q;  // sbaddress1:0
  wk_xlen_t          data_q;  // sbdata1:0

  // ---- Engine
  sb_state_e         state_q;
  sb_state_e         state_d;
  logic              drop_q;  // dmactive was cleared: drop the result
  logic              req_we_q;
  wk_paddr_t         req_addr_q;
  logic        [1:0] req_size_q;
  wk_xlen_t          req_wdata_q;

  logic              busy;
  logic              errs;  // sberror or sbbusyerror set: sbdata accesses do nothing
  logic              wr_addr0;
  logic              wr_addr1;
  logic              acc_data0;
  logic              acc_data1;
  logic              busy_hit;  // an access that busy refuses
  logic              want_rd;  // a DMI access asks for a bus read
  logic              want_wr;  // a DMI access asks for a bus write
  wk_paddr_t         start_addr;
  logic              size_bad;
  logic              align_bad;
  logic              start_ok;  // an access passes its checks
  logic              start;  // and goes to the bus interface
  logic              start_lost;  // or ends at once: the bus interface is in reset
  logic              lost;  // the access held is lost with the bus interface's reset
  logic              done;  // the response arrives
  logic              done_ok;  // and counts: no error, not dropped

  assign busy = (state_q != SB_IDLE);
  assign errs = (sberror_q != SBERR_NONE) || busyerr_q;
  assign wr_addr0 = acc_i.valid && acc_i.we && (acc_i.addr == DM_SBADDRESS0);
  assign wr_addr1 = acc_i.valid && acc_i.we && (acc_i.addr == DM_SBADDRESS1);
  assign acc_data0 = acc_i.valid && (acc_i.addr == DM_SBDATA0);
  assign acc_data1 = acc_i.valid && (acc_i.addr == DM_SBDATA1);
  assign busy_hit = busy && (wr_addr0 || wr_addr1 || acc_data0 || acc_data1);

  // With dmactive low the DM holds its reset values: no DMI access starts a bus access.
  assign want_rd = !dm_clear_i && !busy && !errs && ((wr_addr0 && readonaddr_q) ||
                                      (acc_data0 && !acc_i.we && readondata_q));
  assign want_wr = !dm_clear_i && !busy && !errs && acc_data0 && acc_i.we;
  assign start_addr = wr_addr0 ? {addr_q[PADDR_W-1:DMI_DATA_W], acc_i.wdata} : addr_q;
  assign size_bad = (access_q > SbAccessMax);
  // Misaligned: an address bit below the access size is set.
  assign align_bad = |(start_addr[2:0] & 3'((4'd1 << access_q[1:0]) - 4'd1));
  assign start_ok = (want_rd || want_wr) && !size_bad && !align_bad;
  assign start = start_ok && !biu_dm_in_reset_i;
  assign start_lost = start_ok && biu_dm_in_reset_i;

  // The bus interface in reset answers nothing it was given before: the access ends here, and
  // a response in the same cycle is not taken.
  assign lost = busy && biu_dm_in_reset_i;
  assign done = (state_q == SB_WAIT) && biu_dm_sba_valid_i && !biu_dm_in_reset_i;
  assign done_ok = done && !drop_q && !biu_dm_sba_rsp_i.resp[1];

  // ---- Engine state
  always_comb begin : p_state_d
    state_d = state_q;
    case (state_q)
      SB_IDLE: if (start) state_d = SB_REQ;
      SB_REQ:  if (biu_dm_sba_ready_i) state_d = SB_WAIT;
      SB_WAIT: if (biu_dm_sba_valid_i) state_d = SB_IDLE;
      default: state_d = SB_IDLE;
    endcase
    if (lost) state_d = SB_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SB_IDLE;
      drop_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start) drop_q <= 1'b0;
      else if (busy && dm_clear_i) drop_q <= 1'b1;
    end
  end

  // The request: latched at the start, unchanged until accepted.
  always_ff @(posedge clk_i) begin
    if (start) begin
      req_we_q    <= want_wr;
      req_addr_q  <= start_addr;
      req_size_q  <= access_q[1:0];
      req_wdata_q <= {data_q[XLEN-1:DMI_DATA_W], acc_i.wdata} & size_mask(access_q[1:0]);
    end
  end

  assign dm_biu_sba_valid_o     = (state_q == SB_REQ);
  assign dm_biu_sba_req_o.we    = req_we_q;
  assign dm_biu_sba_req_o.paddr = req_addr_q;
  assign dm_biu_sba_req_o.size  = req_size_q;
  assign dm_biu_sba_req_o.wdata = req_wdata_q;
  assign dm_biu_sba_req_o.priv  = 1'b1;

  // ---- sbcs
  wk_sberror_e sberror_d;
  logic        busyerr_d;

  always_comb begin : p_err_d
    sberror_d = sberror_q;
    busyerr_d = busyerr_q;
    if (acc_i.valid && acc_i.we && (acc_i.addr == DM_SBCS)) begin
      if (acc_i.wdata[22]) busyerr_d = 1'b0;
      sberror_d = wk_sberror_e'(sberror_q & ~acc_i.wdata[14:12]);
    end
    if (busy_hit) busyerr_d = 1'b1;
    if ((want_rd || want_wr) && size_bad) sberror_d = SBERR_SIZE;
    else if ((want_rd || want_wr) && align_bad) sberror_d = SBERR_ALIGN;
    if (done && !drop_q && (biu_dm_sba_rsp_i.resp == AxiDecerr)) sberror_d = SBERR_BADADDR;
    if (done && !drop_q && (biu_dm_sba_rsp_i.resp == AxiSlverr)) sberror_d = SBERR_OTHER;
    // An access lost with the bus interface's reset: "other". sberror is 0 while busy (an
    // access starts only without errors), so this never overwrites another code.
    if (((lost && !drop_q) || start_lost) && (sberror_q == SBERR_NONE)) begin
      sberror_d = SBERR_OTHER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busyerr_q    <= 1'b0;
      sberror_q    <= SBERR_NONE;
      readonaddr_q <= 1'b0;
      access_q     <= SbAccessReset;
      autoinc_q    <= 1'b0;
      readondata_q <= 1'b0;
    end else if (dm_clear_i) begin
      busyerr_q    <= 1'b0;
      sberror_q    <= SBERR_NONE;
      readonaddr_q <= 1'b0;
      access_q     <= SbAccessReset;
      autoinc_q    <= 1'b0;
      readondata_q <= 1'b0;
    end else begin
      busyerr_q <= busyerr_d;
      sberror_q <= sberror_d;
      if (acc_i.valid && acc_i.we && (acc_i.addr == DM_SBCS)) begin
        readonaddr_q <= acc_i.wdata[20];
        access_q     <= acc_i.wdata[19:17];
        autoinc_q    <= acc_i.wdata[16];
        readondata_q <= acc_i.wdata[15];
      end
    end
  end

  // ---- sbaddress and sbdata: datapath registers. The address takes DMI writes while idle
  // and the autoincrement after an access without error; the data takes DMI writes while
  // idle without error and the read data of a read.
  wk_paddr_t addr_d;
  logic      addr_en;
  wk_xlen_t  data_d;
  logic      data_en;

  always_comb begin : p_addr_d
    addr_d  = addr_q;
    addr_en = 1'b0;
    if (wr_addr0 && !busy) begin
      addr_d  = start_addr;
      addr_en = 1'b1;
    end else if (wr_addr1 && !busy) begin
      addr_d  = {acc_i.wdata[AddrHiW-1:0], addr_q[DMI_DATA_W-1:0]};
      addr_en = 1'b1;
    end else if (done_ok && autoinc_q) begin
      addr_d  = req_addr_q + (PADDR_W'(1) << req_size_q);
      addr_en = 1'b1;
    end
  end

  always_comb begin : p_data_d
    data_d  = data_q;
    data_en = 1'b0;
    if (acc_i.we && !busy && !errs && acc_data0) begin
      data_d  = {data_q[XLEN-1:DMI_DATA_W], acc_i.wdata};
      data_en = 1'b1;
    end else if (acc_i.we && !busy && !errs && acc_data1) begin
      data_d  = {acc_i.wdata, data_q[DMI_DATA_W-1:0]};
      data_en = 1'b1;
    end else if (done_ok && !req_we_q) begin
      data_d  = biu_dm_sba_rsp_i.rdata & size_mask(req_size_q);
      data_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dm_clear_i) begin
      addr_q <= '0;
      data_q <= '0;
    end else begin
      if (addr_en) addr_q <= addr_d;
      if (data_en) data_q <= data_d;
    end
  end

  // ---- Read data
  always_comb begin : p_rdata
    case (acc_i.addr)
      DM_SBCS: begin
        rdata_o        = '0;
        rdata_o[31:29] = SbVersion;
        rdata_o[22]    = busyerr_q;
        rdata_o[21]    = busy;  // sbbusy
        rdata_o[20]    = readonaddr_q;
        rdata_o[19:17] = access_q;
        rdata_o[16]    = autoinc_q;
        rdata_o[15]    = readondata_q;
        rdata_o[14:12] = sberror_q;
        rdata_o[11:5]  = 7'(DM_SBASIZE);
        rdata_o[4:0]   = 5'b01111;  // 64, 32, 16 and 8 bits; not 128
      end
      DM_SBADDRESS0: rdata_o = addr_q[DMI_DATA_W-1:0];
      DM_SBADDRESS1: rdata_o = DMI_DATA_W'(addr_q[PADDR_W-1:DMI_DATA_W]);
      DM_SBDATA0:    rdata_o = data_q[DMI_DATA_W-1:0];
      DM_SBDATA1:    rdata_o = data_q[XLEN-1:DMI_DATA_W];
      default:       rdata_o = '0;
    endcase
  end

  // sbaddress1 bits above sbasize are not stored.
  logic unused_addr1;
  assign unused_addr1 = ^acc_i.wdata[DMI_DATA_W-1:AddrHiW];

endmodule
