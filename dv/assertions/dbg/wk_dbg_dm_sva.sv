// wk_dbg_dm_sva: checker of the Debug Module's handshakes and sequencers (doc/debug.rst),
// bound into wk_dbg_dm. DMI: at most one request taken and not answered, the answer held
// with stable content until taken, no request taken while an answer is held. Window: a
// device answer exactly in the cycle after each request; a line read gives exactly four
// beats in the four cycles after it, critical beat first, wrapping, last on the fourth, and
// no new line is taken before the last beat. SBA: the request is held with stable content
// until ready (or until the engine sees the bus interface's reset), one access at a time, a
// response only for an outstanding access; an access held while the synchronized bus reset
// is seen ends at the next edge, with sberror 7 unless its result is dropped, and sbbusy is
// low at most 8 cycles after rst_win_ni falls. The hart's window events come one at a time,
// go implies busy, a command ends only on HALTED after GOING, on EXCEPTION or on a hart
// reset, and the hart reset output follows ndmreset and hartreset one cycle later. Every
// output into another reset domain (hart control, window answers, the SBA request) changes
// only in the time step of a rising clock edge, never at an asynchronous reset assertion,
// unless the receivers are in reset too.
module wk_dbg_dm_sva
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import wk_dbg_dm_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             rst_win_ni,
    // DMI
    input logic             dmi_req_valid_i,
    input logic             dmi_req_ready_o,
    input logic             dmi_rsp_valid_o,
    input logic             dmi_rsp_ready_i,
    input wk_dmi_rsp_t      dmi_rsp_o,
    // Window
    input logic             win_dev_valid_i,
    input logic             win_dev_ready_o,
    input logic             win_dev_rsp_valid_o,
    input logic             win_line_valid_i,
    input logic             win_line_ready_o,
    input wk_line_rd_req_t  win_line_req_i,
    input logic             win_line_beat_valid_o,
    input wk_line_rd_beat_t win_line_beat_o,
    // SBA
    input logic             dm_biu_sba_valid_o,
    input logic             biu_dm_sba_ready_i,
    input wk_dev_req_t      dm_biu_sba_req_o,
    input logic             biu_dm_sba_valid_i,
    input logic             sba_in_reset,            // rst_win_ni low, synchronized
    input logic             sba_busy,                // sbbusy (request or wait)
    input logic             sba_drop,                // the access's result is dropped
    input wk_sberror_e      sba_sberror,             // sbcs.sberror
    // Internal state
    input logic             win_halted,
    input logic             win_going,
    input logic             win_resuming,
    input logic             win_exception,
    input logic             busy,
    input logic             go,
    input logic             abs_run,                 // sequencer in RUN (after GOING)
    input logic             unavail,
    input logic             ndmreset_q,
    input logic             hartreset_q,
    input logic             dm_clear,
    input logic             dm_core_reset_o,
    input logic             dm_core_haltreq_o,
    input logic             dm_core_resethaltreq_o,
    input logic             ndmreset_o,
    input logic             dmactive_o
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ---- DMI
  logic dmi_open_q;  // a request was taken and its answer not yet taken

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dmi_open_q <= 1'b0;
    else if (dmi_req_valid_i && dmi_req_ready_o) dmi_open_q <= 1'b1;
    else if (dmi_rsp_valid_o && dmi_rsp_ready_i) dmi_open_q <= 1'b0;
  end

  a_dmi_one :
  assert property ((dmi_req_valid_i && dmi_req_ready_o) |-> !dmi_rsp_valid_o)
  else $error("wk_dbg_dm: DMI request taken while an answer is pending");
  a_dmi_rsp_only_open :
  assert property (dmi_rsp_valid_o |-> dmi_open_q)
  else $error("wk_dbg_dm: DMI answer without a request");
  a_dmi_rsp_hold :
  assert property ((dmi_rsp_valid_o && !dmi_rsp_ready_i) |=> dmi_rsp_valid_o && $stable(dmi_rsp_o))
  else $error("wk_dbg_dm: DMI answer withdrawn or changed before it was taken");
  a_dmi_answer :
  assert property ((dmi_req_valid_i && dmi_req_ready_o) |=> dmi_rsp_valid_o)
  else $error("wk_dbg_dm: DMI request not answered in the next cycle");

  // ---- Window, device port (reset with the requester: the rules hold across a DM reset)
  a_dev_rsp :
  assert property (disable iff (!rst_win_ni)
      (win_dev_valid_i && win_dev_ready_o) |=> win_dev_rsp_valid_o)
  else $error("wk_dbg_dm: window device request not answered in the next cycle");
  a_dev_rsp_only :
  assert property (disable iff (!rst_win_ni) win_dev_rsp_valid_o |-> $past(
      win_dev_valid_i && win_dev_ready_o
  ))
  else $error("wk_dbg_dm: window device answer without a request");

  // ---- Window, line port
  logic line_take;
  assign line_take = win_line_valid_i && win_line_ready_o;

  a_line_beats :
  assert property (disable iff (!rst_win_ni) line_take |=>
      (win_line_beat_valid_o && !win_line_beat_o.last &&
       (win_line_beat_o.beat == $past(
      win_line_req_i.paddr[5:4]
  )) && (win_line_beat_o.mshr == $past(
      win_line_req_i.mshr
  ))) ##1 (win_line_beat_valid_o && !win_line_beat_o.last && (win_line_beat_o.beat == $past(
      win_line_beat_o.beat
  ) + 2'd1)) ##1 (win_line_beat_valid_o && !win_line_beat_o.last && (win_line_beat_o.beat == $past(
      win_line_beat_o.beat
  ) + 2'd1)) ##1 (win_line_beat_valid_o && win_line_beat_o.last && (win_line_beat_o.beat == $past(
      win_line_beat_o.beat
  ) + 2'd1)))
  else $error("wk_dbg_dm: a window line read did not give four wrapping beats in order");
  a_line_one :
  assert property (disable iff (!rst_win_ni)
      (win_line_beat_valid_o && !win_line_beat_o.last) |-> !win_line_ready_o)
  else $error("wk_dbg_dm: a window line read taken before the last beat of the previous");
  a_line_no_err :
  assert property (win_line_beat_valid_o |-> !win_line_beat_o.err)
  else $error("wk_dbg_dm: window line beat with an error");

  // ---- SBA
  localparam int unsigned SbaLostCycles = 8;  // sbbusy low after a fall of rst_win_ni
  localparam int unsigned WinRstCycW = 4;

  logic                  sba_open_q;  // accepted, response pending; a bus reset forgets it
  logic [WinRstCycW-1:0] win_rst_cyc_q;  // cycles with rst_win_ni low, saturating

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sba_open_q <= 1'b0;
    else if (!rst_win_ni) sba_open_q <= 1'b0;
    else if (dm_biu_sba_valid_o && biu_dm_sba_ready_i) sba_open_q <= 1'b1;
    else if (biu_dm_sba_valid_i) sba_open_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) win_rst_cyc_q <= '0;
    else if (rst_win_ni) win_rst_cyc_q <= '0;
    else if (win_rst_cyc_q != '1) win_rst_cyc_q <= win_rst_cyc_q + WinRstCycW'(1);
  end

  // The engine drops the request at the edge after it sees the bus reset: no hold then.
  a_sba_hold :
  assert property ((dm_biu_sba_valid_o && !biu_dm_sba_ready_i && !sba_in_reset) |=>
      dm_biu_sba_valid_o && $stable(
      dm_biu_sba_req_o
  ))
  else $error("wk_dbg_dm: SBA request withdrawn or changed before it was accepted");
  a_sba_lost_end :
  assert property (sba_in_reset |=> !sba_busy && !dm_biu_sba_valid_o)
  else $error("wk_dbg_dm: SBA access held while the bus interface is seen in reset");
  a_sba_lost_err :
  assert property ((sba_busy && sba_in_reset && !sba_drop && !dm_clear) |=>
      (sba_sberror == SBERR_OTHER))
  else $error("wk_dbg_dm: SBA access lost at a bus reset without sberror 7");
  a_sba_lost_bound :
  assert property ((32'(win_rst_cyc_q) >= SbaLostCycles) |-> !sba_busy)
  else $error("wk_dbg_dm: sbbusy set 8 cycles after the bus interface's reset fell");
  a_sba_one :
  assert property (dm_biu_sba_valid_o |-> !sba_open_q)
  else $error("wk_dbg_dm: SBA request while an access is outstanding");
  a_sba_aligned :
  assert property (dm_biu_sba_valid_o |->
      ((dm_biu_sba_req_o.paddr[2:0] & 3'((4'd1 << dm_biu_sba_req_o.size) - 4'd1)) == 3'd0))
  else $error("wk_dbg_dm: misaligned SBA request");
  // The bus interface answers only an outstanding access (an assumption on the requester).
  a_sba_rsp_open :
  assert property (biu_dm_sba_valid_i |-> sba_open_q)
  else $error("wk_dbg_dm: SBA response without an outstanding access");

  // ---- Outputs into other reset domains: only at a clock edge (a zero-delay simulation shows
  // an asynchronous reset assertion as a change at any other time), except in the time step in
  // which the receivers' reset (the window requester's, the core's) falls or while it is low:
  // at power-on the DM's reset asserts at once. A change between edges is judged at the next
  // edge, when every event of its time step is known.
  realtime edge_t = 0;
  realtime ctl_off_t = -1.0;  // time of the last hart-control or SBA change between edges
  realtime win_off_t = -1.0;  // the same for the window outputs
  realtime rcv_rst_t = -2.0;  // time of the last fall of rst_win_ni

  always @(negedge rst_win_ni) rcv_rst_t = $realtime;

  always @(dm_core_haltreq_o or dm_core_resethaltreq_o or dm_core_reset_o or ndmreset_o or
           dmactive_o or dm_biu_sba_valid_o) begin
    if ($realtime != edge_t && $realtime != 0) ctl_off_t = $realtime;
  end

  always @(win_dev_rsp_valid_o or win_line_ready_o or win_line_beat_valid_o) begin
    if ($realtime != edge_t && $realtime != 0) win_off_t = $realtime;
  end

  always @(posedge clk_i) begin
    a_ctl_at_edge :
    assert (ctl_off_t < 0 || ctl_off_t == rcv_rst_t || !rst_win_ni)
    else $error("wk_dbg_dm: a hart-control or SBA output changed between clock edges");
    a_win_at_edge :
    assert (win_off_t < 0 || win_off_t == rcv_rst_t || !rst_win_ni)
    else $error("wk_dbg_dm: a window output changed between clock edges");
    ctl_off_t = -1.0;
    win_off_t = -1.0;
    edge_t = $realtime;
  end

  // ---- Hart events and the abstract command sequencer
  a_events_one :
  assert property ($onehot0({win_halted, win_going, win_resuming, win_exception}))
  else $error("wk_dbg_dm: two window events in one cycle");
  a_go_busy :
  assert property (go |-> busy)
  else $error("wk_dbg_dm: go set without a busy command");
  a_busy_end :
  assert property ((busy && !dm_clear) ##1 !busy |-> $past(
      (abs_run && win_halted) || win_exception || unavail
  ))
  else $error("wk_dbg_dm: an abstract command ended without HALTED, EXCEPTION or a reset");
  a_core_reset :
  assert property (dm_core_reset_o == (ndmreset_q || hartreset_q))
  else $error("wk_dbg_dm: hart reset output differs from ndmreset or hartreset");

endmodule
