// wk_dbg_dm_win: the Debug Module's 4 KiB memory window (doc/debug.rst, memory window and
// debug ROM): the debug ROM (a constant table), WHERETO, the abstract program, progbuf0-7
// with the implicit ebreak, data0-1 and FLAGS, and the hart's HALTED, GOING, RESUMING and
// EXCEPTION writes, which become one-cycle events (combinational from the request).
// Device port: always ready; a request taken at edge t is answered in cycle t+1 from a
// register (read data shifted to the low bytes, err 0). Line port: a request is taken while
// no line read is in progress or its last beat is out; the four 128-bit beats follow in the
// next four cycles from a register, critical beat first, wrapping. Offsets that hold nothing
// read 0 and ignore writes. DMI accesses reach data0-1 and progbuf0-7 (rdata_o, buf_we_i).
// The two ports' handshake state is reset with their requester (rst_win_ni, the bus
// interface's reset), not by the DM's reset: every access taken is answered, also across a
// DM reset, in which the FLAGS read 0 and the hart's writes make no event that the DM keeps.
module wk_dbg_dm_win
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import wk_dbg_dm_pkg::*;
(
    input logic clk_i,  // core clock, free-running
    input logic rst_win_ni,  // reset of the window's requester (the bus interface)
    input logic dm_clear_i,  // dmactive is 0: clear the buffers
    // DMI access of data0-1 and progbuf0-7
    input wk_dm_acc_t acc_i,
    input logic buf_we_i,  // the access may write them
    output wk_dm_word_t rdata_o,  // data0-1, progbuf0-7; 0 otherwise
    // Abstract command
    input logic prog_load_i,  // load WHERETO and the program
    input wk_dm_word_t whereto_i,
    input wk_dm_word_t prog_i[DM_PROG_WORDS],
    input logic go_i,  // FLAGS bit 0
    input logic resume_i,  // FLAGS bit 1
    // Hart events (the hart wrote the word)
    output logic halted_o,
    output logic going_o,
    output logic resuming_o,
    output logic exception_o,
    // Device port: the hart's loads and stores in debug mode
    input logic win_dev_valid_i,
    output logic win_dev_ready_o,
    input wk_dev_req_t win_dev_req_i,
    output logic win_dev_rsp_valid_o,
    output wk_dev_rsp_t win_dev_rsp_o,
    // Line port: the I-cache's line reads in debug mode
    input logic win_line_valid_i,
    output logic win_line_ready_o,
    input wk_line_rd_req_t win_line_req_i,
    output logic win_line_beat_valid_o,
    output wk_line_rd_beat_t win_line_beat_o
);

  localparam int unsigned DwIdxW = DBG_WIN_OFF_W - 3;  // 64-bit word index in the window
  localparam int unsigned TabW = 5;  // index of the words with content
  localparam int unsigned RomWords = 16;
  localparam int unsigned BeatsPerLine = LINE_BYTES / 16;

  localparam int unsigned TabEntries = 20;

  typedef logic [DwIdxW-1:0] dw_idx_t;
  typedef logic [63:0] dword_t;
  typedef dword_t [TabEntries-1:0] tab_t;

  // 32-bit word indices of the hart's event words
  localparam logic [DBG_WIN_OFF_W-3:0] HaltedWord = DBG_HALTED_OFF[DBG_WIN_OFF_W-1:2];
  localparam logic [DBG_WIN_OFF_W-3:0] GoingWord = DBG_GOING_OFF[DBG_WIN_OFF_W-1:2];
  localparam logic [DBG_WIN_OFF_W-3:0] ResumingWord = DBG_RESUMING_OFF[DBG_WIN_OFF_W-1:2];
  localparam logic [DBG_WIN_OFF_W-3:0] ExceptionWord = DBG_EXCEPTION_OFF[DBG_WIN_OFF_W-1:2];
  localparam dw_idx_t DataDw = DBG_DATA_OFF[DBG_WIN_OFF_W-1:3];

  if (DM_PROG_WORDS != 8 || DBG_PROGBUF_WORDS != 8 || DBG_DATA_WORDS != 2) begin : g_bad_layout
    $error("wk_dbg_dm_win: the window table holds 8 program, 8 progbuf and 2 data words");
  end

  // ==========================================================================================
  // Debug ROM at 0x800 (doc/debug.rst): one 64-byte line of RV64 instructions
  // ==========================================================================================
  function automatic wk_dm_word_t rom_word(logic [3:0] i);
    case (i)
      4'd0:    return 32'h7b24_1073;  // 0x800 halt:  csrw  dscratch0, s0
      4'd1:    return 32'h00c0_006f;  // 0x804        j     park (0x810)
      4'd2:    return 32'h1000_2623;  // 0x808 exception: sw zero, 0x10c(zero)  EXCEPTION
      4'd3:    return 32'h0010_0073;  // 0x80c        ebreak (re-enter at the halt entry)
      4'd4:    return 32'h1000_2023;  // 0x810 park:  sw    zero, 0x100(zero)  HALTED
      4'd5:    return 32'h4000_4403;  // 0x814        lbu   s0, 0x400(zero)    FLAGS
      4'd6:    return 32'hfe04_0ce3;  // 0x818        beqz  s0, park
      4'd7:    return 32'h0014_7413;  // 0x81c        andi  s0, s0, 1          go?
      4'd8:    return 32'h0004_1863;  // 0x820        bnez  s0, go (0x830)
      4'd9:    return 32'h1000_2423;  // 0x824        sw    zero, 0x108(zero)  RESUMING
      4'd10:   return 32'h7b20_2473;  // 0x828        csrr  s0, dscratch0
      4'd11:   return 32'h7b20_0073;  // 0x82c        dret
      4'd12:   return 32'h1000_2223;  // 0x830 go:    sw    zero, 0x104(zero)  GOING
      4'd13:   return 32'h0000_100f;  // 0x834        fence.i
      4'd14:   return 32'h7b20_2473;  // 0x838        csrr  s0, dscratch0
      default: return 32'hac5f_f06f;  // 0x83c        j     0x300 (WHERETO)
    endcase
  endfunction

  // ==========================================================================================
  // Storage
  // ==========================================================================================
  wk_dm_word_t       whereto_q;
  wk_dm_word_t       prog_q                                     [    DM_PROG_WORDS];
  wk_dm_word_t       progbuf_q                                  [DBG_PROGBUF_WORDS];
  wk_dm_word_t       data_q                                     [   DBG_DATA_WORDS];

  // ---- Device request decode
  logic              dev_take;
  logic              dev_we;
  dw_idx_t           dev_dw;
  logic        [2:0] dev_off;  // byte offset in the 64-bit word
  logic        [7:0] dev_bmask;  // bytes written
  dword_t            dev_wdata;  // write data in its byte lanes
  logic              data_hart_we;

  assign win_dev_ready_o = 1'b1;
  assign dev_take        = win_dev_valid_i;
  assign dev_we          = dev_take && win_dev_req_i.we;
  assign dev_dw          = win_dev_req_i.paddr[DBG_WIN_OFF_W-1:3];
  assign dev_off         = win_dev_req_i.paddr[2:0];
  assign dev_bmask       = 8'((9'(1) << (4'd1 << win_dev_req_i.size)) - 9'(1)) << dev_off;
  assign dev_wdata       = win_dev_req_i.wdata << {dev_off, 3'b000};
  assign data_hart_we    = dev_we && (dev_dw == DataDw);

  assign halted_o        = dev_we && (win_dev_req_i.paddr[DBG_WIN_OFF_W-1:2] == HaltedWord);
  assign going_o         = dev_we && (win_dev_req_i.paddr[DBG_WIN_OFF_W-1:2] == GoingWord);
  assign resuming_o      = dev_we && (win_dev_req_i.paddr[DBG_WIN_OFF_W-1:2] == ResumingWord);
  assign exception_o     = dev_we && (win_dev_req_i.paddr[DBG_WIN_OFF_W-1:2] == ExceptionWord);

  // ---- WHERETO and the abstract program: loaded when a command starts
  always_ff @(posedge clk_i) begin
    if (dm_clear_i || prog_load_i) begin
      whereto_q <= dm_clear_i ? INSN_EBREAK : whereto_i;
      for (int unsigned i = 0; i < DM_PROG_WORDS; i++) begin
        prog_q[i] <= dm_clear_i ? INSN_EBREAK : prog_i[i];
      end
    end
  end

  // ---- progbuf0-7: written by the debugger
  for (genvar i = 0; i < DBG_PROGBUF_WORDS; i++) begin : g_progbuf
    always_ff @(posedge clk_i) begin
      if (dm_clear_i) begin
        progbuf_q[i] <= '0;
      end else if (buf_we_i && (acc_i.addr == DM_PROGBUF0 + wk_dm_addr_t'(i))) begin
        progbuf_q[i] <= acc_i.wdata;
      end
    end
  end

  // ---- data0-1: written by the debugger and by the hart (its byte lanes); the hart's
  // bytes win where both write in the same cycle.
  for (genvar i = 0; i < DBG_DATA_WORDS; i++) begin : g_data
    wk_dm_word_t data_d;
    logic        data_en;

    always_comb begin : p_data_d
      data_d  = data_q[i];
      data_en = 1'b0;
      if (buf_we_i && (acc_i.addr == DM_DATA0 + wk_dm_addr_t'(i))) begin
        data_d  = acc_i.wdata;
        data_en = 1'b1;
      end
      if (data_hart_we) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (dev_bmask[4*i+b]) begin
            data_d[8*b+:8] = dev_wdata[32*i+8*b+:8];
            data_en = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (dm_clear_i) data_q[i] <= '0;
      else if (data_en) data_q[i] <= data_d;
    end
  end

  // ---- DMI read of data0-1 and progbuf0-7
  always_comb begin : p_rdata
    rdata_o = '0;
    if (dm_is_data(acc_i.addr)) rdata_o = data_q[acc_i.addr[0]];
    else if (dm_is_progbuf(acc_i.addr)) rdata_o = progbuf_q[acc_i.addr[2:0]];
  end

  // ==========================================================================================
  // Window read: the 64-bit words with content in one table, a small decode in front
  // ==========================================================================================
  tab_t tab;

  always_comb begin : p_tab
    tab[0]  = {32'd0, whereto_q};  // 0x300
    tab[1]  = {prog_q[1], prog_q[0]};  // 0x340
    tab[2]  = {prog_q[3], prog_q[2]};
    tab[3]  = {prog_q[5], prog_q[4]};
    tab[4]  = {prog_q[7], prog_q[6]};
    tab[5]  = {progbuf_q[1], progbuf_q[0]};  // 0x360
    tab[6]  = {progbuf_q[3], progbuf_q[2]};
    tab[7]  = {progbuf_q[5], progbuf_q[4]};
    tab[8]  = {progbuf_q[7], progbuf_q[6]};
    tab[9]  = {32'd0, INSN_EBREAK};  // 0x380: impebreak
    tab[10] = {data_q[1], data_q[0]};  // 0x3C0
    tab[11] = {62'd0, resume_i, go_i};  // 0x400: FLAGS
    for (int unsigned r = 0; r < RomWords / 2; r++) begin
      tab[12+r] = {rom_word(4'(2 * r + 1)), rom_word(4'(2 * r))};  // 0x800
    end
  end

  // Table index of a 64-bit word of the window; hit 0 for words that hold nothing.
  function automatic logic [TabW:0] tab_index(dw_idx_t dw);
    logic [TabW-1:0] idx;
    logic            hit;
    hit = 1'b1;
    idx = '0;
    if (dw == dw_idx_t'(DBG_WHERETO_OFF >> 3)) idx = 5'd0;
    else if (dw[DwIdxW-1:2] == DBG_ABSTRACT_OFF[DBG_WIN_OFF_W-1:5]) idx = 5'd1 + 5'(dw[1:0]);
    else if (dw[DwIdxW-1:2] == DBG_PROGBUF_OFF[DBG_WIN_OFF_W-1:5]) idx = 5'd5 + 5'(dw[1:0]);
    else if (dw == DBG_PROGBUF_OFF[DBG_WIN_OFF_W-1:3] + dw_idx_t'(4)) idx = 5'd9;
    else if (dw == DataDw) idx = 5'd10;
    else if (dw == dw_idx_t'(DBG_FLAGS_OFF >> 3)) idx = 5'd11;
    else if (dw[DwIdxW-1:3] == DBG_ROM_OFF[DBG_WIN_OFF_W-1:6]) idx = 5'd12 + 5'(dw[2:0]);
    else hit = 1'b0;
    return {hit, idx};
  endfunction

  function automatic dword_t tab_read(tab_t t, dw_idx_t dw);
    logic [TabW:0] hi;
    hi = tab_index(dw);
    return hi[TabW] ? t[hi[TabW-1:0]] : '0;
  endfunction

  // ---- Device answer, registered
  logic     dev_rsp_valid_q;
  wk_xlen_t dev_rdata_q;

  always_ff @(posedge clk_i or negedge rst_win_ni) begin
    if (!rst_win_ni) dev_rsp_valid_q <= 1'b0;
    else dev_rsp_valid_q <= dev_take;
  end

  always_ff @(posedge clk_i) begin
    if (dev_take && !win_dev_req_i.we) begin
      dev_rdata_q <= tab_read(tab, dev_dw) >> {dev_off, 3'b000};
    end
  end

  assign win_dev_rsp_valid_o = dev_rsp_valid_q;
  assign win_dev_rsp_o.err   = 1'b0;
  assign win_dev_rsp_o.rdata = dev_rdata_q;

  // ---- Line reads: four beats from registers, critical beat first
  logic         line_valid_q;  // a beat is out in this cycle
  logic [  1:0] line_cnt_q;  // beats out before this one
  logic [  1:0] line_beat_q;  // quarter of the line of this beat
  logic [  5:0] line_q;  // line in the window (offset[11:6])
  logic [  1:0] line_mshr_q;
  logic         line_last;
  logic         line_take;
  logic         line_next;  // the next beat of the same line goes out
  logic [  5:0] rd_line;
  logic [  1:0] rd_beat;
  logic [127:0] beat_data_q;

  assign line_last = line_valid_q && (line_cnt_q == 2'(BeatsPerLine - 1));
  assign win_line_ready_o = !line_valid_q || line_last;
  assign line_take = win_line_valid_i && win_line_ready_o;
  assign line_next = line_valid_q && !line_last;

  assign rd_line = line_take ? win_line_req_i.paddr[DBG_WIN_OFF_W-1:LINE_OFF_W] : line_q;
  assign rd_beat = line_take ? win_line_req_i.paddr[LINE_OFF_W-1:4] : line_beat_q + 2'd1;

  always_ff @(posedge clk_i or negedge rst_win_ni) begin
    if (!rst_win_ni) begin
      line_valid_q <= 1'b0;
      line_cnt_q   <= '0;
    end else if (line_take) begin
      line_valid_q <= 1'b1;
      line_cnt_q   <= '0;
    end else if (line_next) begin
      line_cnt_q <= line_cnt_q + 2'd1;
    end else begin
      line_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_take) begin
      line_q      <= rd_line;
      line_mshr_q <= win_line_req_i.mshr;
    end
    if (line_take || line_next) begin
      line_beat_q <= rd_beat;
      beat_data_q <= {
        tab_read(tab, {rd_line, rd_beat, 1'b1}), tab_read(tab, {rd_line, rd_beat, 1'b0})
      };
    end
  end

  assign win_line_beat_valid_o = line_valid_q;
  assign win_line_beat_o.mshr  = line_mshr_q;
  assign win_line_beat_o.beat  = line_beat_q;
  assign win_line_beat_o.data  = beat_data_q;
  assign win_line_beat_o.err   = 1'b0;
  assign win_line_beat_o.last  = line_last;

  // Address bits above the window, the device access's privilege and the line request's
  // kind do not change the answer. DMI accesses reach the buffers through buf_we_i (writes)
  // and the address (reads).
  logic unused_req;
  assign unused_req = ^{
    acc_i.valid,
    acc_i.we,
    win_dev_req_i.paddr[PADDR_W-1:DBG_WIN_OFF_W],
    win_dev_req_i.priv,
    win_line_req_i.paddr[PADDR_W-1:DBG_WIN_OFF_W],
    win_line_req_i.paddr[3:0],
    win_line_req_i.instr,
    win_line_req_i.priv
  };

endmodule
