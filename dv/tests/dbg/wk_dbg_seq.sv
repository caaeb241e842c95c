// wk_dbg_seq: debugger sequencer of the top-level testbench. A program asks for a debugger
// action by writing the testbench device's DBG_SEQ register (sequence number in [7:0], its
// argument in [63:8]); the sequencer runs the requests one at a time, in order, on the
// sequence library (wk_dbg_lib, which holds the JTAG agent) and counts each finished one in
// DBG_DONE, which the program polls before it checks the effects (registers the debugger
// changed, memory written by system bus access or through the program buffer, where it
// resumed). The sequences are in dv/tests/dbg/seq, one per file. Before the first request
// the JTAG pins stay in the agent's idle state (TRST_N low, TCK stopped), so programs that do
// not debug run as without a debugger. A failed check ends the test (wk_tb_pkg::dbg_fail).
// rst_dm_no is high except in a sequence that resets the Debug Module: the testbench ANDs it
// into the core's rst_dm_ni.
module wk_dbg_seq
  import wk_dbg_tb_pkg::*;
  import wk_cosim_pkg::*;
(
    input  logic clk_i,       // core clock: the sequencer polls the request queue on it
    // JTAG, debugger side
    output logic tck_o,
    output logic tms_o,
    output logic tdi_o,
    output logic trst_no,
    input  logic tdo_i,
    input  logic tdo_en_i,
    // Debug outputs of the core, observed
    input  logic ndmreset_i,
    input  logic dmactive_i,
    input  logic stoptime_i,
    // The commit unit's wfi wait (rob_pmu_wfi_idle), observed
    input  logic wfi_idle_i,
    // A beat of a line read on the Debug Module's window port, observed
    input  logic win_beat_i,
    // Debug Module reset pulse (active low), into the core's rst_dm_ni
    output logic rst_dm_no
);
  timeunit 1ns; timeprecision 1ps;

  wk_dbg_lib u_lib (
      .tck_o     (tck_o),
      .tms_o     (tms_o),
      .tdi_o     (tdi_o),
      .trst_no   (trst_no),
      .tdo_i     (tdo_i),
      .tdo_en_i  (tdo_en_i),
      .ndmreset_i(ndmreset_i),
      .dmactive_i(dmactive_i),
      .stoptime_i(stoptime_i)
  );

  // Address of a program symbol (ELF); a missing one fails the test.
  function automatic logic [63:0] sym(string name);
    longint unsigned a;
    a = wk_elf_symbol(name);
    if (a == '1) u_lib.fail({"program has no symbol ", name});
    return a;
  endfunction

  // The pattern the GPR and FPR sequences leave in register r (the programs check it).
  function automatic logic [63:0] pattern(int unsigned r, logic [63:0] salt);
    return (64'hA5A5_0000_0000_0000 ^ (64'(r) * 64'h0001_0203_0405_0607)) ^ salt;
  endfunction

  // rst_dm_ni low for dm_reset_cycles core cycles, from a fraction of a core cycle after an
  // edge (asynchronous to the clock). on_line: the pulse starts in a cycle in which the window
  // gives a line beat (the ROM line fetched at the entry), else a fixed time after the
  // call, whatever the hart's window accesses.
  int unsigned dm_reset_cycles = 20;
  initial rst_dm_no = 1'b1;

  task automatic dm_reset_pulse(input bit on_line);
    int unsigned n;
    n = 0;
    if (on_line) begin
      while (!win_beat_i && n < 100000) begin
        @(posedge clk_i);
        n++;
      end
      u_lib.check(win_beat_i, "no line read of the window at the entry into debug mode");
    end else begin
      repeat (37) @(posedge clk_i);
    end
    #(0.4ns);
    u_lib.note($sformatf("rst_dm_ni low for %0d core cycles", dm_reset_cycles));
    rst_dm_no = 1'b0;
    repeat (dm_reset_cycles) @(posedge clk_i);
    #(0.4ns);
    rst_dm_no = 1'b1;
  endtask

  `include "seq/wk_dbg_seq_examine.svh"
  `include "seq/wk_dbg_seq_gpr.svh"
  `include "seq/wk_dbg_seq_fpr.svh"
  `include "seq/wk_dbg_seq_csr.svh"
  `include "seq/wk_dbg_seq_progbuf.svh"
  `include "seq/wk_dbg_seq_sba.svh"
  `include "seq/wk_dbg_seq_step.svh"
  `include "seq/wk_dbg_seq_trigger.svh"
  `include "seq/wk_dbg_seq_ebreak.svh"
  `include "seq/wk_dbg_seq_expect_halt.svh"
  `include "seq/wk_dbg_seq_reset.svh"
  `include "seq/wk_dbg_seq_halt_wfi.svh"
  `include "seq/wk_dbg_seq_halt_qch.svh"
  `include "seq/wk_dbg_seq_sba_reset.svh"
  `include "seq/wk_dbg_seq_dm_reset.svh"
  `include "seq/wk_dbg_seq_halt_loop.svh"
  `include "seq/wk_dbg_seq_qch_sba.svh"
  `include "seq/wk_dbg_seq_sba_busreset.svh"

  initial begin
    longint unsigned req;
    logic [55:0] arg;
    forever begin
      @(posedge clk_i);
      if (wk_tb_pkg::dbg_seq_q.size() != 0) begin
        req = wk_tb_pkg::dbg_seq_q.pop_front();
        arg = req[63:8];
        u_lib.note($sformatf("sequence %0d, argument 0x%0h", req[7:0], arg));
        u_lib.start();
        case (int'(req[7:0]))
          SeqExamine: seq_examine();
          SeqGpr: seq_gpr();
          SeqFpr: seq_fpr();
          SeqCsr: seq_csr();
          SeqProgbuf: seq_progbuf();
          SeqSba: seq_sba();
          SeqStep: seq_step();
          SeqTrigger: seq_trigger();
          SeqEbreakOn: seq_ebreak(arg[2:0]);
          SeqExpectHalt: seq_expect_halt(arg);
          SeqResetHalt: seq_reset(arg[0], 1'b1);
          SeqReset: seq_reset(arg[0], 1'b0);
          SeqHaltWfi: seq_halt_wfi();
          SeqHaltQch: seq_halt_qch();
          SeqSbaReset: seq_sba_reset();
          SeqDmReset: seq_dm_reset(arg[0]);
          SeqHaltLoop: seq_halt_loop(arg);
          SeqQchSba: seq_qch_sba();
          SeqSbaBusReset: seq_sba_busreset();
          default: u_lib.fail($sformatf("unknown debugger sequence %0d", req[7:0]));
        endcase
        u_lib.note($sformatf("sequence %0d done", req[7:0]));
        wk_tb_pkg::dbg_done++;
      end
    end
  end

endmodule
