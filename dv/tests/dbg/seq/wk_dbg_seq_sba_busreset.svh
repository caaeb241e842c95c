// Sequence SeqSbaBusReset (included in wk_dbg_seq): a system bus access lost with a reset of
// the core and the AXI side together. Once the hart waits in wfi (nothing of its own on AXI)
// the debugger starts a 64-bit read of dbg_sba_busreset_table (sbreadonaddr) under
// +bus_reset_sba_r, or a 64-bit write of dbg_sba_busreset_buf (sbaddress0, sbdata1, sbdata0)
// under +bus_reset_sba_w: the plusarg that times the testbench's reset picks the direction.
// The memory agent holds the answer (+axi_rid_hold, +axi_bid_hold); rst_core_ni and
// rst_axi_ni fall together a few core cycles after the AR or AW handshake, rst_dm_ni stays
// high. By the Debug Module's rule for an access lost at a bus reset (doc/debug.rst) the
// access ends with an error: within SbaBusResetBound core cycles of its start sbcs reads
// sbbusy clear, sberror 7 (other), sbbusyerror clear (only sbcs is read while busy) and the
// other fields as written. After sberror is cleared (1s written to it) a 64-bit read of
// dbg_sba_busreset_table+8 returns Spike's memory (the image, which the memory agent and
// Spike both reload at the reset); after the write, dbg_sba_busreset_buf reads as in Spike
// (the lost write reaches memory neither late nor twice), and a write and read-back of the
// next line work.
localparam int unsigned SeqSbaBusReset = 19;  // wk_dbg.h SEQ_SBA_BUSRESET
localparam longint unsigned SbaBusResetBound = 20000;

int unsigned sba_bus_resets = 0;  // falling edges of the testbench's AXI reset
always @(negedge wk_tb_top.rst_axi_n) sba_bus_resets++;

task automatic seq_sba_busreset();
  localparam logic [63:0] PatLost = 64'hC3A5_5A3C_0F1E_2D4B;
  localparam logic [63:0] Pat = 64'h6B2D_F00D_9E37_79B9;
  localparam logic [31:0] SbcsAccessMask = 32'h7 << SbAccessLsb;
  logic [63:0] table_a;
  logic [63:0] buf_a;
  logic [63:0] v;
  logic [63:0] exp;
  logic [31:0] sbcs_w;
  logic [31:0] idle_exp;
  logic [31:0] c;
  logic [2:0] e;
  longint unsigned t0;
  int unsigned resets0;
  bit write;
  bit done;
  string kind;
  string msg;
  write = $test$plusargs("bus_reset_sba_w");
  if (!write && !$test$plusargs("bus_reset_sba_r")) begin
    u_lib.fail("no +bus_reset_sba_r or +bus_reset_sba_w: the access would not meet a reset");
    return;
  end
  kind    = write ? "write" : "read";
  table_a = sym("dbg_sba_busreset_table");
  buf_a   = sym("dbg_sba_busreset_buf");
  while (!wfi_idle_i) @(posedge clk_i);
  repeat (200) @(posedge clk_i);
  u_lib.check(wfi_idle_i, {"the hart left wfi before the system bus ", kind});
  resets0 = sba_bus_resets;
  if (write) begin
    sbcs_w = 32'd3 << SbAccessLsb;
    u_lib.dmi_wr(DmSbcs, sbcs_w);
    u_lib.dmi_wr(DmSbaddress1, buf_a[63:32]);
    u_lib.dmi_wr(DmSbaddress0, buf_a[31:0]);
    u_lib.dmi_wr(DmSbdata1, PatLost[63:32]);
    t0 = wk_tb_pkg::core_cycle;
    u_lib.dmi_wr(DmSbdata0, PatLost[31:0]);
  end else begin
    sbcs_w = (32'h1 << SbReadonaddr) | (32'd3 << SbAccessLsb);
    u_lib.dmi_wr(DmSbcs, sbcs_w);
    u_lib.dmi_wr(DmSbaddress1, table_a[63:32]);
    t0 = wk_tb_pkg::core_cycle;
    u_lib.dmi_wr(DmSbaddress0, table_a[31:0]);
  end
  // sbcs without error and not busy: the reset value with the fields written
  idle_exp = (SbcsReset & ~SbcsAccessMask) | sbcs_w;
  done = 0;
  while (!done && wk_tb_pkg::core_cycle - t0 <= SbaBusResetBound) begin
    u_lib.dmi_rd(DmSbcs, c);
    done = !c[SbBusy];
  end
  msg = $sformatf("%0d bus resets during the system bus %s, expected 1", sba_bus_resets - resets0,
                  kind);
  u_lib.check(sba_bus_resets == resets0 + 1, msg);
  msg = $sformatf(
      "sbcs 0x%08h: sbbusy set %0d core cycles after a %s across the bus reset",
      c,
      wk_tb_pkg::core_cycle - t0,
      kind
  );
  u_lib.check(done, msg);
  if (!done) return;
  msg = $sformatf("sbcs after the %s lost with the bus reset", kind);
  u_lib.check32(msg, c, idle_exp | (32'(SberrOther) << SbErrorLsb));
  // Clear sberror: 1s into its field, the other fields as before
  u_lib.dmi_wr(DmSbcs, sbcs_w | (32'h7 << SbErrorLsb));
  u_lib.dmi_expect(DmSbcs, idle_exp, '1, "sbcs after clearing sberror");
  // Later accesses
  u_lib.sba_read(table_a + 8, 3, v, e);
  u_lib.check(e == SberrNone, $sformatf("system bus read after the bus reset: sberror %0d", e));
  exp = u_lib.ref_mem(table_a + 8, 3);
  u_lib.check64("system bus read of dbg_sba_busreset_table+8 after the bus reset", v, exp);
  if (!write) return;
  u_lib.sba_read(buf_a, 3, v, e);
  u_lib.check(e == SberrNone, $sformatf("system bus read after the bus reset: sberror %0d", e));
  exp = u_lib.ref_mem(buf_a, 3);
  u_lib.check64("system bus read of the write lost with the bus reset", v, exp);
  u_lib.sba_write(buf_a + 64, 3, Pat, e);
  u_lib.check(e == SberrNone, $sformatf("system bus write after the bus reset: sberror %0d", e));
  u_lib.sba_read(buf_a + 64, 3, v, e);
  u_lib.check(e == SberrNone, $sformatf("system bus read after the bus reset: sberror %0d", e));
  u_lib.check64("system bus read back after the bus reset", v, Pat);
endtask
