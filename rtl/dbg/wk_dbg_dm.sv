// wk_dbg_dm: the Debug Module for one hart (doc/debug.rst), on the free-running core clock,
// reset only by rst_ni. Parts: wk_dbg_dm_regs (DMI decode, dmcontrol, dmstatus, the hart's
// state, the answer register), wk_dbg_dm_abs (abstract commands), wk_dbg_dm_win (the memory
// window with the debug ROM, program buffer and data) and wk_dbg_dm_sba (system bus access).
// DMI: one request at a time, answered in the cycle after it is taken, held until taken.
// Window: device requests always ready, answered in the next cycle; line reads answered by
// four beats in the next four cycles. SBA: one access at a time, request held until ready.
// Hart-control outputs come from flops. rst_ni comes from wk_rst_gen (asserted at a clock
// edge); the window ports' handshakes are reset with their requester (rst_win_ni). The SBA
// engine sees that reset as data (rst_win_state_ni, its generator's flop), two DM-domain flops
// late, and ends an access it loses.
module wk_dbg_dm
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import wk_dbg_dm_pkg::*;
(
    input  logic             clk_i,                   // core clock, free-running
    input  logic             rst_ni,                  // Debug Module reset (wk_rst_gen)
    input  logic             rst_win_ni,              // reset of the window's requester (BIU)
    input  logic             rst_win_state_ni,        // the same reset's state, as data
    // DMI (core clock side of the DTM's crossing); one response per request, in order
    input  logic             dmi_req_valid_i,
    output logic             dmi_req_ready_o,
    input  wk_dmi_req_t      dmi_req_i,
    output logic             dmi_rsp_valid_o,
    input  logic             dmi_rsp_ready_i,
    output wk_dmi_rsp_t      dmi_rsp_o,
    // Hart control (levels, from flops)
    output logic             dm_core_haltreq_o,       // halt request (debug interrupt)
    output logic             dm_core_resethaltreq_o,  // halt on the first instruction after reset
    output logic             dm_core_reset_o,         // hart reset: ndmreset or hartreset
    input  logic             core_dm_in_reset_i,      // the hart is held in reset (unavailable)
    output logic             ndmreset_o,              // dmcontrol.ndmreset, to the SoC
    output logic             dmactive_o,              // dmcontrol.dmactive
    // Window: the hart's 64-bit loads and stores in debug mode (BIU routes them), valid/ready
    // request, response valid without ready (one outstanding)
    input  logic             win_dev_valid_i,
    output logic             win_dev_ready_o,
    input  wk_dev_req_t      win_dev_req_i,
    output logic             win_dev_rsp_valid_o,
    output wk_dev_rsp_t      win_dev_rsp_o,
    // Window: the I-cache's 64-byte line reads in debug mode, four 128-bit beats, one per
    // cycle, beats without ready (one line outstanding)
    input  logic             win_line_valid_i,
    output logic             win_line_ready_o,
    input  wk_line_rd_req_t  win_line_req_i,
    output logic             win_line_beat_valid_o,
    output wk_line_rd_beat_t win_line_beat_o,
    // System bus access: requester of the bus interface, one access at a time; response
    // valid without ready
    output logic             dm_biu_sba_valid_o,
    input  logic             biu_dm_sba_ready_i,
    output wk_dev_req_t      dm_biu_sba_req_o,
    input  logic             biu_dm_sba_valid_i,
    input  wk_sba_rsp_t      biu_dm_sba_rsp_i
);

  wk_dm_acc_t  acc;
  wk_dm_word_t abs_rdata;
  wk_dm_word_t win_rdata;
  wk_dm_word_t sba_rdata;
  logic        dm_clear;
  logic        halted;
  logic        resume;
  logic        busy;
  logic        go;
  logic        buf_we;
  logic        prog_load;
  wk_dm_word_t whereto;
  wk_dm_word_t prog            [DM_PROG_WORDS];
  logic        win_halted;
  logic        win_going;
  logic        win_resuming;
  logic        win_exception;
  // rst_win_ni low, synchronized
  logic        biu_dm_in_reset;

  wk_dbg_dm_regs u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dmi_req_valid_i       (dmi_req_valid_i),
      .dmi_req_ready_o       (dmi_req_ready_o),
      .dmi_req_i             (dmi_req_i),
      .dmi_rsp_valid_o       (dmi_rsp_valid_o),
      .dmi_rsp_ready_i       (dmi_rsp_ready_i),
      .dmi_rsp_o             (dmi_rsp_o),
      .acc_o                 (acc),
      .abs_rdata_i           (abs_rdata),
      .win_rdata_i           (win_rdata),
      .sba_rdata_i           (sba_rdata),
      .dm_clear_o            (dm_clear),
      .win_halted_i          (win_halted),
      .win_resuming_i        (win_resuming),
      .abs_busy_i            (busy),
      .halted_o              (halted),
      .resume_o              (resume),
      .dm_core_haltreq_o     (dm_core_haltreq_o),
      .dm_core_resethaltreq_o(dm_core_resethaltreq_o),
      .dm_core_reset_o       (dm_core_reset_o),
      .core_dm_in_reset_i    (core_dm_in_reset_i),
      .ndmreset_o            (ndmreset_o),
      .dmactive_o            (dmactive_o)
  );

  wk_dbg_dm_abs u_abs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dm_clear_i     (dm_clear),
      .acc_i          (acc),
      .rdata_o        (abs_rdata),
      .buf_we_o       (buf_we),
      .halted_i       (halted),
      .unavail_i      (core_dm_in_reset_i),
      .win_going_i    (win_going),
      .win_halted_i   (win_halted),
      .win_exception_i(win_exception),
      .busy_o         (busy),
      .go_o           (go),
      .prog_load_o    (prog_load),
      .whereto_o      (whereto),
      .prog_o         (prog)
  );

  wk_dbg_dm_win u_win (
      .clk_i                (clk_i),
      .rst_win_ni           (rst_win_ni),
      .dm_clear_i           (dm_clear),
      .acc_i                (acc),
      .buf_we_i             (buf_we),
      .rdata_o              (win_rdata),
      .prog_load_i          (prog_load),
      .whereto_i            (whereto),
      .prog_i               (prog),
      .go_i                 (go),
      .resume_i             (resume),
      .halted_o             (win_halted),
      .going_o              (win_going),
      .resuming_o           (win_resuming),
      .exception_o          (win_exception),
      .win_dev_valid_i      (win_dev_valid_i),
      .win_dev_ready_o      (win_dev_ready_o),
      .win_dev_req_i        (win_dev_req_i),
      .win_dev_rsp_valid_o  (win_dev_rsp_valid_o),
      .win_dev_rsp_o        (win_dev_rsp_o),
      .win_line_valid_i     (win_line_valid_i),
      .win_line_ready_o     (win_line_ready_o),
      .win_line_req_i       (win_line_req_i),
      .win_line_beat_valid_o(win_line_beat_valid_o),
      .win_line_beat_o      (win_line_beat_o)
  );

  // The bus interface's reset reaches the SBA engine only as data, through two flops of the
  // DM's domain (rst_win_state_ni: the reset generator's flop, not the reset net). Out of the
  // DM's reset they read "in reset" until they have sampled, two cycles in which dmactive is
  // still 0.
  wk_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_win_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (!rst_win_state_ni),
      .q_o   (biu_dm_in_reset)
  );

  wk_dbg_dm_sba u_sba (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dm_clear_i        (dm_clear),
      .acc_i             (acc),
      .rdata_o           (sba_rdata),
      .dm_biu_sba_valid_o(dm_biu_sba_valid_o),
      .biu_dm_sba_ready_i(biu_dm_sba_ready_i),
      .dm_biu_sba_req_o  (dm_biu_sba_req_o),
      .biu_dm_sba_valid_i(biu_dm_sba_valid_i),
      .biu_dm_sba_rsp_i  (biu_dm_sba_rsp_i),
      .biu_dm_in_reset_i (biu_dm_in_reset)
  );

endmodule
