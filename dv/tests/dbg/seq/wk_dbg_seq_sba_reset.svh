// Sequence SeqSbaReset (included in wk_dbg_seq): a system bus read across a reset of the core
// alone. Once the hart waits in wfi (nothing of its own on AXI) the debugger starts a 64-bit
// read of dbg_sba_table with sbreadonaddr; the testbench holds rst_core_ni low on that read's
// R beat (+core_reset_sba_r). The Debug Module is not reset by it, so the read must end: sbcs
// must read sbbusy clear within SbaResetBound core cycles of the access's start, with no error
// bit, and sbdata the table's word as in Spike's memory. Then a 64-bit write and read of
// dbg_sba_buf and a read of dbg_sba_table+8 must work as usual.
task automatic seq_sba_reset();
  localparam longint unsigned SbaResetBound = 10000;
  localparam logic [63:0] Pat = 64'h5A5A_0F0F_C3C3_9696;
  logic [63:0] table_a;
  logic [63:0] buf_a;
  logic [63:0] v;
  logic [31:0] c;
  logic [31:0] hi;
  logic [2:0] e;
  longint unsigned t0;
  bit done;
  table_a = sym("dbg_sba_table");
  buf_a   = sym("dbg_sba_buf");
  while (!wfi_idle_i) @(posedge clk_i);
  repeat (200) @(posedge clk_i);
  u_lib.check(wfi_idle_i, "the hart left wfi before the system bus read");
  u_lib.dmi_wr(DmSbcs, (32'h1 << SbReadonaddr) | (32'd3 << SbAccessLsb));
  u_lib.dmi_wr(DmSbaddress1, table_a[63:32]);
  t0 = wk_tb_pkg::core_cycle;
  u_lib.dmi_wr(DmSbaddress0, table_a[31:0]);
  done = 0;
  while (!done && wk_tb_pkg::core_cycle - t0 <= SbaResetBound) begin
    u_lib.dmi_rd(DmSbcs, c);
    done = !c[SbBusy];
  end
  u_lib.check(done, $sformatf(
              "sbcs 0x%08h: sbbusy set %0d core cycles after a read across the core reset",
              c,
              wk_tb_pkg::core_cycle - t0
              ));
  u_lib.check(c[SbErrorLsb+:3] == SberrNone && !c[SbBusyerror], $sformatf(
              "sbcs 0x%08h after the read across the core reset", c));
  u_lib.dmi_rd(DmSbdata1, hi);
  u_lib.dmi_rd(DmSbdata0, c);
  u_lib.check64("system bus read across the core reset", {hi, c}, u_lib.ref_mem(table_a, 3));
  u_lib.dmi_wr(DmSbcs, 32'd2 << SbAccessLsb);
  // Later accesses
  u_lib.sba_write(buf_a, 3, Pat, e);
  u_lib.check(e == SberrNone, $sformatf("system bus write after the core reset: sberror %0d", e));
  u_lib.sba_read(buf_a, 3, v, e);
  u_lib.check(e == SberrNone, $sformatf("system bus read after the core reset: sberror %0d", e));
  u_lib.check64("system bus read back after the core reset", v, Pat);
  u_lib.sba_read(table_a + 8, 3, v, e);
  u_lib.check(e == SberrNone, $sformatf("system bus read after the core reset: sberror %0d", e));
  u_lib.check64("system bus read of dbg_sba_table+8", v, u_lib.ref_mem(table_a + 8, 3));
endtask
