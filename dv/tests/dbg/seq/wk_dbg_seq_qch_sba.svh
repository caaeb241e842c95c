// Sequence SeqQchSba (included in wk_dbg_seq): system bus access asked for in Q_STOPPED. The
// hart waits in wfi with no interrupt enabled. Twice the Q-Channel agent requests a quiesce,
// which the core accepts; in Q_STOPPED the debugger asks for a 64-bit system bus read of
// dbg_qch_sba_table (sbreadonaddr, then sbaddress0), the second time for a 64-bit write of
// dbg_qch_sba_buf (sbaddress0, sbdata1, sbdata0). The access must wait: sbbusy reads 1, the
// Q-Channel stays in Q_STOPPED, QACTIVE is high, and nothing goes out on AXI (the power
// controller's checker, a_stopped_bus_idle). The sequence then acts as a controller that
// answers QACTIVE: it releases the request; the access completes after the exit, the read
// with Spike's memory, the write read back. A halt request finally wakes the wfi and the hart
// resumes after it.
task automatic seq_qch_sba();
  localparam logic [63:0] Pat = 64'h5A3C_96F0_0FE1_7D2B;
  localparam int unsigned QStatusStopped = 1;  // q_status: not QACCEPTn
  localparam int unsigned QStatusActive = 3;  // q_status: QACTIVE
  wk_tb_pkg::wk_qreq_cmd_t q;
  longint unsigned acc;
  longint unsigned den;
  logic [63:0] table_a;
  logic [63:0] buf_a;
  logic [63:0] v;
  logic [31:0] c;
  logic [2:0] e;
  bit write;
  string kind;
  table_a = sym("dbg_qch_sba_table");
  buf_a   = sym("dbg_qch_sba_buf");
  for (int i = 0; i < 4000 && !wfi_idle_i; i++) #(10ns);
  u_lib.check(wfi_idle_i, "the hart is not waiting in wfi before the quiesce");
  for (int pass = 0; pass < 2; pass++) begin
    write = (pass == 1);
    if (write) kind = "write";
    else kind = "read";
    acc = wk_tb_pkg::q_accepts;
    den = wk_tb_pkg::q_denies;
    q.want = 1'b1;
    q.delay = 0;
    wk_tb_pkg::qreq_cmd_q.push_back(q);
    for (
        int i = 0; i < 4000 && wk_tb_pkg::q_accepts == acc && wk_tb_pkg::q_denies == den; i++
    ) begin
      #(10ns);
    end
    u_lib.check(wk_tb_pkg::q_accepts == acc + 1 && wk_tb_pkg::q_denies == den, $sformatf(
                "quiesce in wfi: %0d accepted, %0d denied (expected one acceptance)",
                wk_tb_pkg::q_accepts - acc,
                wk_tb_pkg::q_denies - den
                ));
    u_lib.check(!wk_tb_pkg::q_status[QStatusActive],
                "QACTIVE high in Q_STOPPED before the system bus access");
    // The access, asked for in Q_STOPPED.
    if (write) begin
      u_lib.dmi_wr(DmSbcs, 32'd3 << SbAccessLsb);
      u_lib.dmi_wr(DmSbaddress1, buf_a[63:32]);
      u_lib.dmi_wr(DmSbaddress0, buf_a[31:0]);
      u_lib.dmi_wr(DmSbdata1, Pat[63:32]);
      u_lib.dmi_wr(DmSbdata0, Pat[31:0]);
    end else begin
      u_lib.dmi_wr(DmSbcs, (32'h1 << SbReadonaddr) | (32'd3 << SbAccessLsb));
      u_lib.dmi_wr(DmSbaddress1, table_a[63:32]);
      u_lib.dmi_wr(DmSbaddress0, table_a[31:0]);
    end
    #(1000ns);
    u_lib.dmi_rd(DmSbcs, c);
    u_lib.check(
        c[SbBusy], $sformatf(
        "system bus %s asked for in Q_STOPPED completed before the exit (sbcs 0x%08h)", kind, c));
    u_lib.check(wk_tb_pkg::q_status[QStatusStopped],
                "the core left Q_STOPPED before the controller released the request");
    u_lib.check(wk_tb_pkg::q_status[QStatusActive],
                "QACTIVE low while a system bus access waits in Q_STOPPED");
    // The controller sees QACTIVE and releases the request.
    q.want = 1'b0;
    wk_tb_pkg::qreq_cmd_q.push_back(q);
    for (int i = 0; i < 4000 && wk_tb_pkg::q_status[QStatusStopped]; i++) #(10ns);
    u_lib.check(!wk_tb_pkg::q_status[QStatusStopped], "QACCEPTn stays low after the release");
    u_lib.sba_wait(c);
    e = c[SbErrorLsb+:3];
    u_lib.check(e == SberrNone, $sformatf("system bus %s after the exit: sberror %0d", kind, e));
    if (write) begin
      u_lib.ref_mem_write(buf_a, 3, Pat);
      u_lib.sba_read(buf_a, 3, v, e);
      u_lib.check(e == SberrNone, $sformatf("read back of dbg_qch_sba_buf: sberror %0d", e));
      u_lib.check64("dbg_qch_sba_buf written in Q_STOPPED", v, Pat);
    end else begin
      u_lib.dmi_rd(DmSbdata1, v[63:32]);
      u_lib.dmi_rd(DmSbdata0, v[31:0]);
      u_lib.check64("system bus read asked for in Q_STOPPED", v, u_lib.ref_mem(table_a, 3));
    end
    u_lib.note($sformatf(
               "system bus %s in Q_STOPPED completed after the exit", write ? "write" : "read"));
  end
  u_lib.dmi_wr(DmSbcs, 32'd2 << SbAccessLsb);
  u_lib.halt();
  u_lib.resume();
endtask
