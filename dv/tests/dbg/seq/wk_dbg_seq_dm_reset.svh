// Sequence SeqDmReset (included in wk_dbg_seq): rst_dm_ni with the hart parked in the debug ROM
// (halted by an ebreak). rst_dm_ni resets the Debug Module only (doc/integration.rst): the
// hart stays in debug mode, and the park loop writes HALTED in every pass (doc/debug.rst), so
// once dmactive is set again dmstatus shows it halted, with havereset set by the DM's reset,
// within the poll bound. Then abstract register reads return Spike's values (the hart's state
// is intact), dpc is moved past the ebreak and the hart resumes. on_line: the pulse starts
// while a line read of the window is in flight, the entry's fetch of the ROM line
// (dm_reset_pulse).
task automatic seq_dm_reset(input bit on_line);
  bit ok;
  logic [31:0] v;
  logic [63:0] dpc;
  logic [15:0] gprs[$];
  if (on_line) begin
    // The parked hart keeps its ROM line in the I-cache's fill buffer: the window's line
    // reads come at the entry (the ROM's line after the ebreak), so the pulse starts there.
    dm_reset_pulse(1'b1);
  end else begin
    u_lib.wait_halted(ok);
    u_lib.check(ok, "no halt at the ebreak");
    if (!ok) return;
    u_lib.expect_dmstatus(1'b1, "halted at the ebreak");
    dm_reset_pulse(1'b0);
  end
  // The DM comes out of its reset inactive; the debugger activates it again.
  u_lib.dmi_wr(DmControl, 32'h1);
  u_lib.dmi_rd(DmControl, v);
  u_lib.check(v[CtlDmactive], "dmactive does not read 1 after the DM's reset");
  u_lib.wait_halted(ok);
  u_lib.check(ok, "after the DM's reset: dmstatus never shows the parked hart halted");
  if (!ok) return;
  // A DM reset clears resumeack and sets havereset (the hart has not been seen since).
  u_lib.havereset_m = 1;
  u_lib.havereset_known = 1;
  u_lib.resumeack_m = 0;
  u_lib.expect_dmstatus(1'b1, "halted after the DM's reset");
  u_lib.dmi_wr(DmControl, (32'h1 << CtlAckhavereset) | 32'h1);
  u_lib.havereset_m = 0;
  gprs = '{16'h1001, 16'h1002, 16'h1008, 16'h1009, 16'h100a, 16'h1012, 16'h101f};
  foreach (gprs[i]) u_lib.reg_expect(gprs[i], Aarsize64, "GPR after the DM's reset");
  u_lib.reg_expect(16'(CsrMstatus), Aarsize64, "mstatus after the DM's reset");
  u_lib.reg_read(16'(CsrDpc), Aarsize64, dpc);
  u_lib.check64("dpc after the DM's reset", dpc, u_lib.ref_state(SbStatePc, 0));
  u_lib.check(u_lib.ref_mem(dpc, 2) == 64'h0010_0073, "dpc is not at the ebreak");
  u_lib.reg_write(16'(CsrDpc), Aarsize64, dpc + 64'd4);
  u_lib.resume();
endtask
