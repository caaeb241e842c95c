// dbg_tb_tests: the directed tests and the random DMI sequence of tb_dbg (included in it).
// Expected values come from the reference model, which checks every answer; the tests add
// end-to-end checks against the hart model and the system-bus slave.

localparam logic [31:0] PAddiS1M1 = 32'hfff4_8493;  // addi s1, s1, -1
localparam logic [31:0] PBneS1M4 = 32'hfe04_9ee3;  // bne s1, zero, -4
localparam logic [31:0] PLdS1S2 = 32'h0009_3483;  // ld s1, 0(s2)
localparam logic [31:0] PSdS1S2_8 = 32'h0099_3423;  // sd s1, 8(s2)
localparam logic [31:0] PSdS1S2 = 32'h0099_3023;  // sd s1, 0(s2)
localparam logic [31:0] PAddiS1 = 32'h0014_8493;  // addi s1, s1, 1
localparam logic [31:0] PAddiS2_8 = 32'h0089_0913;  // addi s2, s2, 8
localparam logic [31:0] PCsrrS3Mscratch = 32'h3400_29f3;  // csrr s3, mscratch
localparam logic [31:0] PCsrwMscratchS1 = 32'h3404_9073;  // csrw mscratch, s1
localparam logic [31:0] PSdS4S2_16 = 32'h0149_3823;  // sd s4, 16(s2)
localparam logic [31:0] PFldF1S2_16 = 32'h0109_3087;  // fld f1, 16(s2)
localparam logic [31:0] PFsdF1S2_24 = 32'h0019_3c27;  // fsd f1, 24(s2)
localparam logic [31:0] PLdS1S5 = 32'h000a_b483;  // ld s1, 0(s5)
localparam logic [31:0] PLwS1Data0 = 32'h3c00_2483;  // lw s1, 0x3c0(zero)
localparam logic [31:0] PSwS1Data1 = 32'h3c90_2223;  // sw s1, 0x3c4(zero)
localparam logic [31:0] PJal8 = 32'h0080_006f;  // j +8
localparam logic [31:0] PBeq8 = 32'h0000_0463;  // beq zero, zero, +8
localparam logic [31:0] PAddiS2One = 32'h0010_0913;  // addi s2, zero, 1
localparam logic [31:0] PSlliS2_31 = 32'h01f9_1913;  // slli s2, s2, 31
localparam logic [31:0] PLwS3S2_4 = 32'h0049_2983;  // lw s3, 4(s2)
localparam logic [31:0] PSwS3S2_12 = 32'h0139_2623;  // sw s3, 12(s2)
localparam logic [31:0] PLbuS4S2_3 = 32'h0039_4a03;  // lbu s4, 3(s2)
localparam logic [31:0] PShS4S2_6 = 32'h0149_1323;  // sh s4, 6(s2)
localparam logic [31:0] PXorS3S1 = 32'h0099_c9b3;  // xor s3, s3, s1
localparam logic [31:0] PFmvXDS4F2 = 32'he201_0a53;  // fmv.x.d s4, f2
localparam logic [31:0] PFmvDXF3S1 = 32'hf204_81d3;  // fmv.d.x f3, s1
localparam logic [31:0] PCAddiCMv = 32'h89a6_0485;  // c.addi s1, 1; c.mv s3, s1
localparam logic [31:0] PFence = 32'h0ff0_000f;  // fence
localparam logic [31:0] PFenceI = 32'h0000_100f;  // fence.i
localparam logic [31:0] PEcall = 32'h0000_0073;  // ecall
localparam logic [31:0] PIllegal = 32'h0000_0000;  // illegal
localparam logic [31:0] PWfi = 32'h1050_0073;  // wfi (a no-op in debug mode)

localparam int unsigned RegS1 = 'h1009;
localparam int unsigned RegS2 = 'h1012;
localparam int unsigned RegS3 = 'h1013;
localparam int unsigned RegS4 = 'h1014;
localparam int unsigned RegS5 = 'h1015;

longint unsigned trs = 64'h7E57_0000_0000_0001;

// the test's own random stream: the DMI sequence and the values, from +seed
initial begin
  longint unsigned sd;
  if ($value$plusargs("seed=%d", sd)) trs = trs ^ (sd * 64'h9E37_79B9_7F4A_7C15);
  if (trs == 0) trs = 1;
end

function automatic longint unsigned trnd();
  trs = trs ^ (trs << 13);
  trs = trs ^ (trs >> 7);
  trs = trs ^ (trs << 17);
  return trs;
endfunction

function automatic int unsigned trange(int unsigned lo, int unsigned hi);
  return lo + int'(trnd() % (64'(hi) - 64'(lo) + 1));
endfunction

task automatic expect_err(logic [2:0] got, logic [2:0] want, string what);
  check(got == want, $sformatf("%s: cmderr %0d, expected %0d", what, got, want));
endtask

task automatic t_examine();
  logic [ 31:0] v;
  logic [  4:0] cap;
  logic [127:0] dout;
  phase_name = "examine";
  u_jtag.jtag_reset();
  u_jtag.idcode_read(v);
  check(v == DBG_IDCODE, $sformatf("IDCODE 0x%08h", v));
  u_jtag.ir_scan_cap(5'h1F, cap);
  check(cap == 5'b00001, $sformatf("IR capture %b", cap));
  u_jtag.dr_scan(8, 128'hA5, dout);
  check(dout[7:0] == 8'h4A, $sformatf("BYPASS gives 0x%02h", dout[7:0]));
  u_jtag.ir_scan(5'h05);  // any other code selects BYPASS
  u_jtag.dr_scan(8, 128'h3C, dout);
  check(dout[7:0] == 8'h78, $sformatf("code 0x05 (BYPASS) gives 0x%02h", dout[7:0]));
  u_jtag.dtmcs_read(v);
  check(v[3:0] == 1 && v[9:4] == 7 && v[11:10] == 0 && v[14:12] != 0, $sformatf("DTMCS 0x%08h", v));
  u_cov.sample_tdtm(1);
  rd(DmControl, v);
  wr(DmControl, Active);
  rd(DmStatus, v);
  check(v[3:0] == 3 && v[7] && v[22], $sformatf("dmstatus 0x%08h", v));
  rd(DmHartinfo, v);
  rd(DmAbstractcs, v);
  check(v[28:24] == 8 && v[3:0] == 2, $sformatf("abstractcs 0x%08h", v));
  rd(DmSbcs, v);
  rd(DmAuthdata, v);
  rd(DmHaltsum0, v);
  rd(DmCommand, v);
  rd(7'h7F, v);
  rd(7'h13, v);
  rd(DmAbstractauto, v);
  // hartsel: all 20 bits read back, any hart but 0 is nonexistent
  wr(DmControl, Active | (32'h3FF << 16) | (32'h3FF << 6));
  rd(DmControl, v);
  rd(DmStatus, v);
  check(v[15:14] == 2'b11, "hart 0xFFFFF not nonexistent");
  wr(DmControl, Active | (32'h1 << 16));
  rd(DmStatus, v);
  rd(DmHaltsum0, v);
  wr(DmControl, Active);
  rd(DmStatus, v);
  // dmactive 0 holds the DM in reset; a write then changes only dmactive
  wr(DmData0, 32'h0BAD_F00D);
  wr(DmControl, 32'h0);
  rd(DmData0, v);
  rd(DmStatus, v);
  wr(DmControl, Active | (32'h1 << DcHaltreq));
  rd(DmControl, v);
  check(v == Active, $sformatf("dmcontrol 0x%08h after activation with haltreq", v));
  rd(DmData0, v);
  check(v == 0, "data0 kept through dmactive 0");
endtask

task automatic t_halt_resume();
  logic [31:0] v;
  logic [63:0] r;
  logic [ 2:0] e;
  phase_name = "halt_resume";
  halt();
  check(u_hart.iss.debug, "hart not in debug mode after halted");
  rd(DmHaltsum0, v);
  reg_read(CsrDcsr, 1, r, e);
  check(e == 0 && r[8:6] == 3 && r[31:28] == 4, $sformatf("dcsr 0x%0h after a halt request", r));
  resume();
  rd(DmStatus, v);
  // resumereq with haltreq in the same write is not taken; haltreq stays set through a halt
  wr(DmControl, Active | (32'h1 << DcHaltreq));
  poll(DmStatus, 32'h200, 32'h200, 200, v);
  wr(DmControl, Active | (32'h1 << DcHaltreq) | (32'h1 << DcResumereq));
  core_cycles(200);
  rd(DmStatus, v);
  check(v[9], "resumed on a resumereq written with haltreq");
  wr(DmControl, Active);
  // dmactive cleared while parked: the park loop's HALTED tells the DM again
  wr(DmControl, 32'h0);
  wr(DmControl, Active);
  poll(DmStatus, 32'h200, 32'h200, 50, v);
  resume();
  // resumereq while running does nothing
  wr(DmControl, Active | (32'h1 << DcResumereq));
  rd(DmStatus, v);
endtask

task automatic t_regs();
  logic [63:0] v;
  logic [63:0] w;
  logic [2:0] e;
  int unsigned csrs[$];
  phase_name = "registers";
  halt();
  // every GPR and FPR, 64 and 32 bits, read, written, read back
  for (int unsigned r = 'h1000; r < 'h1040; r++) begin
    bit w64;
    w64 = trange(0, 3) != 0;
    reg_read(r, w64, v, e);
    expect_err(e, 0, $sformatf("read of 0x%0h", r));
    w = hart_reg(r);
    check(w64 ? v == w : v[31:0] == w[31:0], $sformatf(
          "0x%0h reads 0x%0h, hart holds 0x%0h", r, v, w));
    u_cov.sample_cmd(r, 0, w64, e);
    w   = {32'(trnd()), 32'(trnd())};
    w64 = trange(0, 2) != 0;
    reg_write(r, w64, w, e);
    expect_err(e, 0, $sformatf("write of 0x%0h", r));
    u_cov.sample_cmd(r, 1, w64, e);
    v = hart_reg(r);
    if (r == 'h1000) check(v == 0, "x0 written");
    else if (w64) check(v == w, $sformatf("0x%0h holds 0x%0h after writing 0x%0h", r, v, w));
    else if (r < 'h1020) check(v == 64'(sx(64'(w[31:0]), 32)), $sformatf("0x%0h 32-bit write", r));
    else check(v == {32'hFFFF_FFFF, w[31:0]}, $sformatf("0x%0h 32-bit write (NaN-boxed)", r));
  end
  // CSRs
  csrs = '{
      CsrMstatus,
      CsrMisa,
      CsrMie,
      CsrMtvec,
      CsrMscratch,
      CsrMepc,
      CsrMcause,
      CsrMtval,
      CsrMhartid,
      CsrDcsr,
      CsrDpc,
      CsrDscratch0,
      CsrDscratch1,
      CsrFflags,
      CsrFrm,
      CsrFcsr
  };
  foreach (csrs[i]) begin
    reg_read(csrs[i], 1, v, e);
    expect_err(e, 0, $sformatf("read of CSR 0x%0h", csrs[i]));
    w = hart_reg(csrs[i]);
    check(v == w, $sformatf("CSR 0x%0h reads 0x%0h, hart holds 0x%0h", csrs[i], v, w));
    u_cov.sample_cmd(csrs[i], 0, 1, e);
    reg_read(csrs[i], 0, v, e);
    check(v[31:0] == w[31:0], $sformatf("CSR 0x%0h 32-bit read", csrs[i]));
  end
  csrs = '{CsrMscratch, CsrMepc, CsrMtval, CsrMcause, CsrMtvec, CsrFcsr, CsrMie};
  foreach (csrs[i]) begin
    bit w64;
    w   = {32'(trnd()), 32'(trnd())};
    w64 = trange(0, 1) == 1;
    reg_write(csrs[i], w64, w, e);
    expect_err(e, 0, $sformatf("write of CSR 0x%0h", csrs[i]));
    u_cov.sample_cmd(csrs[i], 1, w64, e);
    reg_read(csrs[i], 1, v, e);
  end
  // dpc: the hart resumes there
  reg_write(CsrDpc, 1, HartResetPc + 8, e);
  reg_write(CsrDcsr, 0, 32'h0000_8003, e);  // ebreakm
  reg_read(CsrDcsr, 1, v, e);
  check(v[15] && v[8:6] == 3, $sformatf("dcsr 0x%0h", v));
  reg_write(CsrDcsr, 0, 32'h0000_0003, e);
  // a CSR that does not exist: exception in the abstract program
  reg_read('h7C5, 1, v, e);
  expect_err(e, 3, "read of CSR 0x7C5");
  u_cov.sample_cmd('h7C5, 0, 1, e);
  reg_write('hF14, 1, 64'h1234, e);  // read-only mhartid
  expect_err(e, 3, "write of mhartid");
  u_cov.sample_cmd('hF14, 1, 1, e);
  reg_write('h5C0, 0, 64'h55, e);
  expect_err(e, 3, "write of CSR 0x5C0");
  reg_read(RegS1, 1, v, e);
  resume();
endtask

task automatic t_cmderr();
  logic [31:0] v;
  logic [ 2:0] e;
  phase_name = "cmderr";
  halt();
  wr(DmCommand, 32'h0100_0000);  // quick access
  cmd_wait(e);
  expect_err(e, 2, "quick access");
  u_cov.sample_cmd('hFFFF, 0, 0, e);
  wr(DmCommand, 32'h0200_0000);  // access memory
  cmd_wait(e);
  expect_err(e, 2, "access memory");
  wr(DmCommand, 32'h0342_1009);  // aarsize 4
  cmd_wait(e);
  expect_err(e, 2, "aarsize 4");
  wr(DmCommand, 32'h0012_1009);  // aarsize 1
  cmd_wait(e);
  expect_err(e, 2, "aarsize 1");
  wr(DmCommand, 32'h003A_1009);  // aarpostincrement
  cmd_wait(e);
  expect_err(e, 2, "aarpostincrement");
  wr(DmCommand, 32'h0032_1040);  // regno above the FPRs
  cmd_wait(e);
  expect_err(e, 2, "regno 0x1040");
  wr(DmCommand, 32'h0032_C000);
  // cmderr stays; commands and autoexec are ignored until it is cleared
  wr(DmCommand, cmd_reg(RegS1, 0, 1, 1, 0));
  rd(DmAbstractcs, v);
  check(v[10:8] == 2, $sformatf("cmderr %0d after an ignored command", v[10:8]));
  wr(DmAbstractcs, 32'h100);  // clears bit 0 only: cmderr stays 2
  rd(DmAbstractcs, v);
  check(v[10:8] == 2, "cmderr bit 1 cleared by a write of bit 0");
  wr(DmAbstractcs, 32'h200);
  rd(DmAbstractcs, v);
  check(v[10:8] == 0, "cmderr not cleared");
  // neither transfer nor postexec: done at once
  wr(DmCommand, cmd_reg(RegS1, 0, 1, 0, 0));
  cmd_wait(e);
  expect_err(e, 0, "command without transfer or postexec");
  resume();
  wr(DmCommand, cmd_reg(RegS1, 0, 1, 1, 0));
  cmd_wait(e);
  expect_err(e, 4, "command while running");
  u_cov.sample_cmd(RegS1, 0, 1, e);
endtask

// A program buffer that counts s1 down: busy for many DMI accesses.
task automatic long_command(int unsigned n);
  logic [2:0] e;
  reg_write(RegS1, 1, 64'(n), e);
  progbuf_load('{PAddiS1M1, PBneS1M4, InsnEbreak});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
endtask

task automatic t_busy();
  logic [31:0] v;
  logic [63:0] r;
  logic [ 2:0] e;
  phase_name = "busy";
  halt();
  long_command(5000);
  rd(DmAbstractcs, v);
  check(v[12], "abstractcs.busy not set during a long command");
  rd(DmData0, v);  // busy: cmderr 1, the register is returned
  wr(DmData0, 32'hDEAD_0000);
  wr(DmCommand, cmd_reg(RegS1, 0, 1, 1, 0));
  wr(DmAbstractauto, 32'h1);
  wr(DmProgbuf0 + 3, 32'h0);
  wr(DmAbstractcs, 32'h700);
  wr(DmControl, Active | (32'h1 << DcResumereq));  // not taken while busy
  rd(DmAbstractcs, v);
  cmd_wait(e);
  expect_err(e, 1, "accesses while busy");
  u_cov.sample_cmd(0, 0, 1, e);
  rd(DmAbstractauto, v);
  check(v == 0, "abstractauto written while busy");
  reg_read(RegS1, 1, r, e);
  check(r == 0, $sformatf("s1 0x%0h after the count-down", r));
  resume();
endtask

task automatic t_progbuf();
  logic [63:0] r;
  logic [63:0] w;
  logic [ 2:0] e;
  phase_name = "progbuf";
  halt();
  reg_write(RegS2, 1, HartRamBase + 'h100, e);
  reg_write(RegS5, 1, 64'h1000_0000, e);  // access fault
  progbuf_load('{PLdS1S2, PAddiS1, PSdS1S2_8, PCsrrS3Mscratch, PCAddiCMv, PFence, PFenceI, PWfi});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  expect_err(e, 0, "program buffer");
  reg_read(RegS3, 1, r, e);
  check(r == u_hart.iss.x[19], "s3 after the program buffer");
  // transfer and postexec: s4 from data0, then stored and moved through an FPR
  w = {32'(trnd()), 32'(trnd())};
  wr(DmData0, w[31:0]);
  wr(DmData1, w[63:32]);
  progbuf_load('{PSdS4S2_16, PFldF1S2_16, PFsdF1S2_24, PBeq8, PIllegal, PJal8, PIllegal, PFmvXDS4F2
               });
  wr(DmCommand, cmd_reg(RegS4, 1, 1, 1, 1));
  cmd_wait(e);
  expect_err(e, 0, "transfer and program buffer");
  check(u_hart.iss.f[1] == w, "f1 after the program buffer");
  // exceptions: access fault, illegal instruction, ecall; registers before the fault stay
  progbuf_load('{PAddiS1, PLdS1S5, PAddiS1, InsnEbreak});
  reg_read(RegS1, 1, w, e);
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  expect_err(e, 3, "access fault in the program buffer");
  u_cov.sample_cmd(0, 0, 1, e);
  reg_read(RegS1, 1, r, e);
  check(r == w + 1, "s1 after the faulting program buffer");
  progbuf_load('{PAddiS1, PIllegal});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  expect_err(e, 3, "illegal instruction in the program buffer");
  progbuf_load('{PEcall});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  expect_err(e, 3, "ecall in the program buffer");
  // ebreak in the middle; the window's data through loads and stores
  wr(DmData0, 32'h1357_9BDF);
  progbuf_load('{PLwS1Data0, PSwS1Data1, InsnEbreak, PAddiS1, PAddiS1, PAddiS1, PAddiS1, PAddiS1});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  expect_err(e, 0, "program buffer through the window");
  begin
    logic [31:0] d1;
    rd(DmData1, d1);
    check(d1 == 32'h1357_9BDF, $sformatf("data1 0x%08h after the program buffer's store", d1));
  end
  // all eight words without an ebreak: the impebreak ends it
  progbuf_load('{PAddiS1, PAddiS1, PAddiS1, PAddiS1, PAddiS1, PAddiS1, PAddiS1, PAddiS1});
  reg_read(RegS1, 1, w, e);
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  reg_read(RegS1, 1, r, e);
  check(r == w + 8, "eight program buffer words and impebreak");
  // sizes of loads and stores
  progbuf_load('{PLwS3S2_4, PSwS3S2_12, PLbuS4S2_3, PShS4S2_6, PXorS3S1, InsnEbreak});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  expect_err(e, 0, "program buffer loads and stores");
  resume();
endtask

task automatic t_autoexec();
  logic [31:0] v;
  logic [63:0] r;
  logic [2:0] e;
  longint unsigned vals[4];
  phase_name = "abstractauto";
  halt();
  reg_write(RegS2, 1, HartRamBase + 'h400, e);
  // stream writes: data0 written -> s1 = data, sd s1, 0(s2), s2 += 8
  progbuf_load('{PSdS1S2, PAddiS2_8, InsnEbreak});
  wr(DmData1, 32'h0);
  foreach (vals[i]) vals[i] = 64'(32'(trnd()));
  wr(DmData0, vals[0][31:0]);
  wr(DmCommand, cmd_reg(RegS1, 1, 1, 1, 1));
  cmd_wait(e);
  wr(DmAbstractauto, 32'h1);
  // a debugger waits for each command before the next access (else cmderr 1, busy)
  for (int i = 1; i < 4; i++) begin
    wr(DmData0, vals[i][31:0]);
    cmd_wait(e);
    expect_err(e, 0, $sformatf("autoexec write %0d", i));
  end
  cmd_wait(e);
  expect_err(e, 0, "autoexec writes");
  wr(DmAbstractauto, 32'h0);
  for (int i = 0; i < 4; i++)
    check(u_hart.ram[HartRamBase+'h400+8*i] == vals[i], $sformatf("streamed word %0d", i));
  // stream reads: data0 read -> returns s1, then s1 = next word
  reg_write(RegS2, 1, HartRamBase + 'h400, e);
  progbuf_load('{PLdS1S2, PAddiS2_8, InsnEbreak});
  wr(DmCommand, cmd_reg(RegS1, 0, 0, 1, 1));
  cmd_wait(e);
  wr(DmAbstractauto, 32'h1);
  // the first read returns the value of the first command; then word i-1 per read
  for (int i = 0; i < 5; i++) begin
    rd(DmData0, v);
    if (i != 0) check(v == vals[i-1][31:0], $sformatf("streamed read %0d: 0x%08h", i, v));
    cmd_wait(e);
    expect_err(e, 0, $sformatf("autoexec read %0d", i));
  end
  wr(DmAbstractauto, 32'h0);
  cmd_wait(e);
  expect_err(e, 0, "autoexec reads");
  // autoexecprogbuf: writing progbuf0 runs the command
  reg_read(RegS1, 1, r, e);
  progbuf_load('{PAddiS1, InsnEbreak});
  wr(DmCommand, cmd_reg(0, 0, 1, 0, 1));
  cmd_wait(e);
  wr(DmAbstractauto, 32'h1 << 16);
  wr(DmProgbuf0, PAddiS1);
  cmd_wait(e);
  rd(DmProgbuf0, v);
  cmd_wait(e);
  wr(DmAbstractauto, 32'h0);
  begin
    logic [63:0] r2;
    reg_read(RegS1, 1, r2, e);
    check(r2 == r + 3, $sformatf("s1 0x%0h after three program buffer runs from 0x%0h", r2, r));
  end
  resume();
endtask

task automatic sb_wait(output logic [31:0] v);
  poll(DmSbcs, 32'h20_0000, 32'h0, 500, v);
endtask

function automatic logic [31:0] sbcs_cfg(int unsigned access, bit autoinc, bit onaddr, bit ondata);
  return (32'(onaddr) << 20) | (32'(access) << 17) | (32'(autoinc) << 16) | (32'(ondata) << 15);
endfunction

task automatic t_sba();
  logic [31:0] v;
  logic [31:0] hi;
  longint unsigned a;
  phase_name = "sba";
  // every size, written then read back with sbreadonaddr
  for (int unsigned sz = 0; sz < 4; sz++) begin
    longint unsigned d;
    int unsigned n;
    n = 1 << sz;
    a = 64'h8000_2000 + 64'(16 * sz) + 64'(n * trange(0, 15 / n));
    d = {32'(trnd()), 32'(trnd())};
    wr(DmSbcs, sbcs_cfg(sz, 0, 1, 0));
    wr(DmSbaddress1, 32'(a >> 32));
    wr(DmSbaddress0, 32'(a));  // reads (sbreadonaddr)
    sb_wait(v);
    if (sz == 3) wr(DmSbdata1, d[63:32]);
    wr(DmSbdata0, d[31:0]);
    sb_wait(v);
    u_cov.sample_sba(sz, 1, v[14:12]);
    for (int b = 0; b < n; b++)
    check(u_sba.rd_byte(a + 64'(b)) == d[8*b+:8], $sformatf("SBA write byte %0d", b));
    wr(DmSbaddress0, 32'(a));
    sb_wait(v);
    u_cov.sample_sba(sz, 0, v[14:12]);
    rd(DmSbdata0, v);
    if (sz == 3) rd(DmSbdata1, hi);
  end
  // autoincrement with sbreadondata: a stream of reads
  wr(DmSbcs, sbcs_cfg(2, 1, 1, 1));
  wr(DmSbaddress1, 0);
  wr(DmSbaddress0, 32'h8000_3000);
  for (int i = 0; i < 6; i++) begin
    sb_wait(v);
    rd(DmSbdata0, v);
  end
  rd(DmSbaddress0, v);
  // autoincrement writes of 64 bits
  wr(DmSbcs, sbcs_cfg(3, 1, 0, 0));
  wr(DmSbaddress0, 32'h8000_3100);
  for (int i = 0; i < 4; i++) begin
    wr(DmSbdata1, 32'(trnd()));
    wr(DmSbdata0, 32'(trnd()));
    sb_wait(v);
  end
  rd(DmSbaddress0, v);
  check(v == 32'h8000_3120, $sformatf("sbaddress0 0x%08h after four autoincremented writes", v));
  // errors: DECERR 2, SLVERR 7, misaligned 3, unsupported size 4
  wr(DmSbcs, sbcs_cfg(2, 1, 1, 0));
  wr(DmSbaddress0, 32'(SbaDecerrLo + 'h40));
  sb_wait(v);
  check(v[14:12] == 2, $sformatf("sberror %0d on DECERR", v[14:12]));
  u_cov.sample_sba(2, 0, v[14:12]);
  wr(DmSbdata0, 32'h1);  // ignored while sberror
  rd(DmSbaddress0, v);
  wr(DmSbcs, sbcs_cfg(2, 0, 0, 0) | 32'h7000);
  wr(DmSbaddress0, 32'(SbaSlverrLo + 'h8));
  wr(DmSbdata0, 32'h2);
  sb_wait(v);
  check(v[14:12] == 7, $sformatf("sberror %0d on SLVERR", v[14:12]));
  u_cov.sample_sba(2, 1, v[14:12]);
  wr(DmSbcs, sbcs_cfg(2, 0, 0, 0) | 32'h7000);
  wr(DmSbaddress0, 32'h8000_3002);
  wr(DmSbdata0, 32'h3);
  rd(DmSbcs, v);
  check(v[14:12] == 3, $sformatf("sberror %0d on a misaligned access", v[14:12]));
  u_cov.sample_sba(2, 1, v[14:12]);
  wr(DmSbcs, sbcs_cfg(4, 0, 0, 0) | 32'h7000);
  wr(DmSbaddress0, 32'h8000_3000);
  wr(DmSbdata0, 32'h4);
  rd(DmSbcs, v);
  check(v[14:12] == 4, $sformatf("sberror %0d on a 128-bit access", v[14:12]));
  u_cov.sample_sba(4, 1, v[14:12]);
  wr(DmSbcs, sbcs_cfg(2, 0, 0, 0) | 32'h7000);
  // sbbusyerror: accesses while the slave is slow
  u_sba.lat_min = 3000;
  u_sba.lat_max = 3000;
  wr(DmSbaddress0, 32'h8000_3200);
  wr(DmSbdata0, 32'h5);
  wr(DmSbdata0, 32'h6);  // while busy
  wr(DmSbaddress0, 32'h8000_3300);  // while busy
  rd(DmSbcs, v);
  u_sba.lat_min = 0;
  u_sba.lat_max = 12;
  sb_wait(v);
  check(v[22], "sbbusyerror not set");
  u_cov.sample_sba(2, 1, 3'd5);
  wr(DmSbcs, 32'h40_0000);
  rd(DmSbcs, v);
  check(!v[22], "sbbusyerror not cleared");
endtask

task automatic t_reset();
  logic [31:0] v;
  logic [63:0] r;
  logic [ 2:0] e;
  phase_name = "reset";
  // ndmreset
  wr(DmControl, Active | (32'h1 << DcNdmreset));
  rd(DmStatus, v);
  check(v[24] && v[12], $sformatf("dmstatus 0x%08h during ndmreset", v));
  u_cov.sample_status(v);
  rd(DmControl, v);
  wr(DmControl, Active);
  poll(DmStatus, 32'h0100_1000, 32'h0, 50, v);
  check(v[18], "havereset not set after ndmreset");
  wr(DmControl, Active | (32'h1 << DcAckhavereset));
  rd(DmStatus, v);
  check(!v[18], "havereset not cleared");
  // hartreset
  wr(DmControl, Active | (32'h1 << DcHartreset));
  rd(DmControl, v);
  check(v[DcHartreset], "hartreset does not read back");
  wr(DmControl, Active);
  poll(DmStatus, 32'h1000, 32'h0, 50, v);
  check(v[18], "havereset not set after hartreset");
  wr(DmControl, Active | (32'h1 << DcAckhavereset));
  // resethaltreq: halted before the first instruction, cause 5
  wr(DmControl, Active | (32'h1 << DcSetresethaltreq));
  wr(DmControl, Active | (32'h1 << DcHartreset));
  wr(DmControl, Active);
  poll(DmStatus, 32'h200, 32'h200, 100, v);
  reg_read(CsrDcsr, 1, r, e);
  check(r[8:6] == 5, $sformatf("dcsr cause %0d after a reset-halt request", r[8:6]));
  reg_read(CsrDpc, 1, r, e);
  check(r == HartResetPc, $sformatf("dpc 0x%0h after a reset-halt request", r));
  wr(DmControl, Active | (32'h1 << DcClrresethaltreq) | (32'h1 << DcSetresethaltreq));
  // a hart reset during a command ends it with cmderr 4
  long_command(5000);
  wr(DmControl, Active | (32'h1 << DcHartreset));
  wr(DmControl, Active);
  cmd_wait(e);
  expect_err(e, 4, "hart reset during a command");
  u_cov.sample_cmd(0, 0, 1, e);
  poll(DmStatus, 32'h1000, 32'h0, 50, v);
  rd(DmStatus, v);
  check(v[11], "hart not running after a reset without the reset-halt request");
  wr(DmControl, Active | (32'h1 << DcAckhavereset));
endtask

task automatic t_dmi_busy();
  logic [31:0] v;
  logic [1:0] s;
  int unsigned r0;
  real keep;
  phase_name = "dmi_busy";
  // no Run-Test/Idle cycles and a core clock slower than TCK: the agent meets busy, resets
  // and captures again
  keep = clk_ns;
  clk_ns = 400.0;
  r0 = u_jtag.dmi_retries;
  u_jtag.dmi_idle_override = 0;
  u_jtag.busy_extra = 0;
  for (int i = 0; i < 12; i++) begin
    wr(DmData0, 32'(i) * 32'h0101_0101);
    rd(DmData0, v);
    check(v == 32'(i) * 32'h0101_0101, "data0 with busy retries");
    u_jtag.busy_extra = 0;
  end
  check(u_jtag.dmi_retries > r0, "no busy answer without idle cycles");
  u_cov.sample_tdtm(2);
  u_jtag.dmi_idle_override = -1;
  u_jtag.busy_extra = 0;
  // raw scans: a capture right after the update is busy, sticky, and drops later requests
  wr(DmData1, 32'hA5A5_0001);
  u_jtag.dmi_scan(2'd1, DmData1, '0, s, v);
  u_jtag.dmi_scan(2'd0, '0, '0, s, v);
  check(s == 3, $sformatf("capture right after an update reports %0d", s));
  u_jtag.dmi_scan(2'd2, DmData1, 32'hBAD0_BAD0, s, v);  // ignored: sticky busy
  check(s == 3, "busy not sticky");
  u_jtag.dtmcs_read(v);
  check(v[11:10] == 3, $sformatf("dtmcs.dmistat %0d", v[11:10]));
  u_jtag.dmi_reset();
  u_jtag.idle(300);
  u_jtag.dmi_scan(2'd0, '0, '0, s, v);
  check(s == 0 && v == 32'hA5A5_0001, $sformatf("after dmireset: status %0d data 0x%08h", s, v));
  core_cycles(5);
  check(port_log.size() == 1 && port_log[0].op == 1, "the request refused as busy reached the DM");
  port_log.delete();
  rd(DmData1, v);
  check(v == 32'hA5A5_0001, "data1 written by a refused request");
  clk_ns = keep;
  u_cov.sample_tdtm(3);
endtask

task automatic t_hardreset();
  logic [31:0] v;
  logic [1:0] s;
  real keep;
  phase_name = "dmihardreset";
  wr(DmData0, 32'h1111_1111);
  wr(DmData1, 32'h2222_2222);
  // a slow core clock keeps the access outstanding across the dmihardreset
  keep   = clk_ns;
  clk_ns = 3000.0;
  u_jtag.dmi_scan(2'd1, DmData1, '0, s, v);
  u_jtag.dmi_hard_reset();
  core_cycles(20);
  clk_ns = keep;
  core_cycles(20);
  u_jtag.dmi_scan(2'd0, '0, '0, s, v);
  check(s == 0 && v == 0, $sformatf("after dmihardreset: status %0d data 0x%08h", s, v));
  port_log.delete();
  rd(DmData0, v);
  check(v == 32'h1111_1111, $sformatf("read after dmihardreset returns 0x%08h", v));
  u_cov.sample_tdtm(4);
endtask

task automatic t_trst();
  logic [31:0] v;
  logic [1:0] s;
  real keep;
  phase_name = "trst";
  wr(DmData0, 32'h3333_3333);
  wr(DmData1, 32'h4444_4444);
  keep   = clk_ns;
  clk_ns = 3000.0;
  u_jtag.dmi_scan(2'd1, DmData1, '0, s, v);
  u_jtag.trst_pulse(40.0);
  u_jtag.jtag_reset();
  u_jtag.idcode_read(v);
  check(v == DBG_IDCODE, "IDCODE after TRST");
  core_cycles(20);
  clk_ns = keep;
  core_cycles(20);
  port_log.delete();
  rd(DmData0, v);
  check(v == 32'h3333_3333, $sformatf("read after TRST returns 0x%08h", v));
  // TRST in the middle of a scan, at a random time
  u_jtag.quiet = 1;
  fork
    begin
      logic [1:0] s2;
      u_jtag.dmi_write(DmData0, 32'h5555_5555, s2);
    end
    begin
      #(real'(trange(100, 2000)));
      u_jtag.trst_pulse(30.0);
    end
  join
  u_jtag.quiet = 0;
  u_jtag.jtag_reset();
  core_cycles(50);
  port_log.delete();
  wr(DmData1, 32'h6666_6666);
  rd(DmData1, v);
  check(v == 32'h6666_6666, "access after a TRST in a scan");
  u_cov.sample_tdtm(5);
endtask

// The DM's reset reaches the DM (the generator's output falls): the model starts again.
task automatic dm_reset_enter();
  @(negedge rst_dm_n);
  model.dm_reset(cycle);
  dmi_pending.delete();
endtask

// rst_dm_ni low for 5 core cycles; then dmihardreset recovers the DTM (reset with the DM).
task automatic dm_reset_pulse();
  logic [31:0] v;
  logic [ 1:0] s;
  @(posedge clk);
  rst_dm_raw_n <= 1'b0;
  dm_reset_enter();
  core_cycles(5);
  rst_dm_raw_n <= 1'b1;
  @(posedge rst_dm_n);
  core_cycles(5);
  u_jtag.idle(20);
  u_jtag.dmi_scan(2'd0, '0, '0, s, v);
  u_jtag.dmi_hard_reset();
  port_log.delete();
endtask

task automatic t_dm_reset();
  logic [31:0] v;
  logic [ 1:0] s;
  phase_name = "dm_reset";
  wr(DmData0, 32'h7777_7777);
  u_jtag.dmi_scan(2'd1, DmData0, '0, s, v);
  dm_reset_pulse();
  rd(DmControl, v);
  check(v == 0, $sformatf("dmcontrol 0x%08h after the DM's reset", v));
  wr(DmControl, Active);
  rd(DmData0, v);
  check(v == 0, "data0 after the DM's reset");
  u_cov.sample_tdtm(6);
endtask

// ---- dmactive 0 (the Debug Specification, dmcontrol.dmactive; doc/debug.rst): the DM's
// state takes its reset values, and no DMI access starts a system bus access or an abstract
// command. Done twice: after a write of dmactive 1 then 0 with the hart halted and the system
// bus registers loaded, and from the DM's reset (rst_dm_ni) with the hart running. From the
// start of each DMI access to SbQuietCycles core cycles after its end the system-bus request
// stays low, the slave grants nothing and no request to the hart rises.
localparam int unsigned SbQuietCycles = 50;
// sbcs at its reset value: sbversion 1, sbaccess 2, sbasize 56, sbaccess8-64 (sbaccess128 0)
localparam logic [31:0] SbcsReset = (32'd1 << 29) | (32'd2 << 17) | (32'd56 << 5) | 32'hF;

// core cycles with the system-bus request valid, and with a request to the hart
int unsigned sba_valid_cycles = 0;
int unsigned hart_req_cycles = 0;
always @(posedge clk) begin
  if (sba_valid) sba_valid_cycles++;
  if (haltreq || resethaltreq || core_reset || ndmreset) hart_req_cycles++;
end

// A DMI access with dmactive 0: nothing on the bus or to the hart during it and after it.
task automatic inactive_acc(bit write, logic [6:0] a, logic [31:0] wd, output logic [31:0] v);
  int unsigned reqs0;
  int unsigned valid0;
  int unsigned hreq0;
  string what;
  what   = $sformatf("DMI %s 0x%02h 0x%08h", write ? "write" : "read", a, wd);
  reqs0  = u_sba.reqs;
  valid0 = sba_valid_cycles;
  hreq0  = hart_req_cycles;
  dmi_acc(write, a, wd, v);
  core_cycles(SbQuietCycles);
  check(sba_valid_cycles == valid0 && u_sba.reqs == reqs0, $sformatf(
        "dmactive 0: %s: system-bus request valid in %0d cycles, %0d granted",
        what,
        sba_valid_cycles - valid0,
        u_sba.reqs - reqs0
        ));
  check(hart_req_cycles == hreq0, $sformatf(
        "dmactive 0: %s: a request to the hart in %0d cycles", what, hart_req_cycles - hreq0));
endtask

task automatic t_sba_inactive();
  logic [31:0] v;
  logic [31:0] hi;
  logic [31:0] d;
  longint unsigned a;
  int unsigned ends0;
  int unsigned entries0;
  logic [63:0] s1;
  acc_t seq[$];
  for (int unsigned src = 0; src < 2; src++) begin
    phase_name = src == 0 ? "sba_inactive dmactive 1 then 0" : "sba_inactive DM reset";
    if (src == 0) begin
      // settings away from their reset values, no access started
      halt();
      s1 = hart_reg(RegS1);
      wr(DmSbcs, sbcs_cfg(3, 1, 0, 0));
      wr(DmSbaddress1, 32'h0000_0000);
      wr(DmSbaddress0, 32'h8000_3500);
      wr(DmData0, 32'h1234_5678);
      wr(DmControl, 32'h0);
    end else dm_reset_pulse();
    ends0 = u_hart.cmd_ends;
    entries0 = u_hart.entries;
    // sbcs with read on address and on data at 32 and 64 bits (and autoincrement), then
    // sbaddress0-1 and sbdata0-1 written, sbdata0 read, sbcs read (its reset value); an
    // abstract register read, and a register write with postexec
    seq.delete();
    for (int unsigned k = 0; k < 4; k++) begin
      seq.push_back('{1, DmSbcs, sbcs_cfg(k < 2 ? 3 : 2, k[0], k != 3, k != 2)});
      seq.push_back('{1, DmSbaddress1, 32'h0});
      seq.push_back('{1, DmSbaddress0, 32'h8000_3600 + 32'(8 * k)});
      seq.push_back('{1, DmSbdata1, 32'(trnd())});
      seq.push_back('{1, DmSbdata0, 32'(trnd())});
      seq.push_back('{0, DmSbdata0, 32'h0});
      seq.push_back('{0, DmSbcs, 32'h0});
    end
    seq.push_back('{1, DmCommand, cmd_reg(RegS1, 0, 1, 1, 0)});
    seq.push_back('{1, DmData0, 32'h0BAD_0BAD});
    seq.push_back('{1, DmCommand, cmd_reg(RegS1, 1, 1, 1, 1)});
    seq.push_back('{0, DmAbstractcs, 32'h0});
    seq.push_back('{0, DmSbaddress0, 32'h0});
    seq.push_back('{0, DmSbaddress1, 32'h0});
    seq.push_back('{0, DmSbdata1, 32'h0});
    foreach (seq[i]) begin
      inactive_acc(seq[i].write, seq[i].addr, seq[i].data, v);
      if (seq[i].write) continue;
      if (seq[i].addr == DmSbcs) begin
        check(v == SbcsReset, $sformatf("dmactive 0: sbcs 0x%08h, reset value 0x%08h", v, SbcsReset
              ));
      end else if (seq[i].addr == DmAbstractcs) begin
        check(v[12] == 0 && v[10:8] == 0, $sformatf(
              "dmactive 0: abstractcs 0x%08h after a command", v));
      end else check(v == 0, $sformatf("dmactive 0: 0x%02h reads 0x%08h", seq[i].addr, v));
    end
    check(u_hart.cmd_ends == ends0 && u_hart.entries == entries0,
          "dmactive 0: the hart ran an abstract command");
    if (src == 0) begin
      check(hart_reg(RegS1) == s1, "dmactive 0: s1 changed by a command");
      wr(DmControl, Active);
      poll(DmStatus, 32'h200, 32'h200, 200, v);
      check(hart_reg(RegS1) == s1, "s1 changed by a command after dmactive 1");
      resume();
    end else wr(DmControl, Active);
    // dmactive 1: a 32-bit write and a read of the same address complete
    rd(DmSbcs, v);
    check(v == SbcsReset, $sformatf("sbcs 0x%08h after dmactive 1", v));
    a = 64'h8000_3700 + 64'(8 * src);
    d = 32'(trnd());
    wr(DmSbaddress1, 32'(a >> 32));
    wr(DmSbaddress0, 32'(a));
    wr(DmSbdata0, d);
    sb_wait(v);
    check(v[14:12] == 0, $sformatf("sberror %0d on the write after dmactive 1", v[14:12]));
    for (int b = 0; b < 4; b++) begin
      check(u_sba.rd_byte(a + 64'(b)) == d[8*b+:8], $sformatf(
            "byte %0d of the write after dmactive 1", b));
    end
    wr(DmSbcs, sbcs_cfg(2, 0, 1, 0));
    wr(DmSbaddress0, 32'(a));
    sb_wait(v);
    check(v[14:12] == 0, $sformatf("sberror %0d on the read after dmactive 1", v[14:12]));
    rd(DmSbdata0, hi);
    check(hi == d, $sformatf("read 0x%08h after dmactive 1, wrote 0x%08h", hi, d));
    wr(DmSbcs, sbcs_cfg(2, 0, 0, 0));
  end
endtask

// rst_dm_ni with the hart parked in the ROM (doc/debug.rst: the park loop writes HALTED in
// every pass): asserted at a random phase of the core clock while a window device access
// (on_line 0) or a line read (on_line 1) is in flight, low for 20 core cycles. Every access
// the hart made must be answered (the hart model would wait for ever), and every output of
// the DM into another reset domain changes only at a core clock edge (wk_dbg_dm_sva). Then,
// with dmactive set again, dmstatus shows the hart halted, a register read returns the hart's
// value and the hart resumes.
task automatic t_dm_reset_parked(bit on_line);
  logic [31:0] v;
  logic [63:0] r;
  logic [2:0] e;
  int unsigned n;
  phase_name = on_line ? "dm_reset_parked_line" : "dm_reset_parked_dev";
  halt();
  // haltreq stays set across the reset, so that its output falls with the reset
  wr(DmControl, Active | (32'h1 << DcHaltreq));
  n = 0;
  while (!(on_line ? (win_line_valid && win_line_ready) : (win_dev_valid && win_dev_ready)) &&
         n < 20000) begin
    @(posedge clk);
    n++;
  end
  check(n < 20000, "no window access of the parked hart");
  #(clk_ns * real'(trange(5, 95)) / 100.0);
  rst_dm_raw_n = 1'b0;
  dm_reset_enter();
  core_cycles(20);
  #(clk_ns * real'(trange(5, 95)) / 100.0);
  rst_dm_raw_n = 1'b1;
  @(posedge rst_dm_n);
  // The parked hart keeps reading the window; a lost answer leaves it waiting for ever, so
  // the count of owed answers never returns to 0.
  n = 0;
  while ((dev_owed != 0 || beats_owed != 0) && n < 200) begin
    @(posedge clk);
    n++;
  end
  if (n == 200) begin
    $fatal(1, "[tb_dbg] %s: the window left %0d device answers and %0d line beats unanswered",
           phase_name, dev_owed, beats_owed);
  end
  u_jtag.dmi_scan(2'd0, '0, '0, e[1:0], v);
  u_jtag.dmi_hard_reset();
  port_log.delete();
  wr(DmControl, Active);
  poll(DmStatus, 32'h200, 32'h200, 200, v);
  wr(DmControl, Active | (32'h1 << DcAckhavereset));
  reg_read(RegS1, 1, r, e);
  expect_err(e, 0, "register read after the DM's reset");
  check(r == hart_reg(RegS1), $sformatf(
        "s1 0x%016h after the DM's reset, the hart holds 0x%016h", r, hart_reg(RegS1)));
  resume();
  u_cov.sample_tdtm(7);
endtask

// Reset skew in the DMI crossings: a crossing's read-pointer registers clear skew_ns after
// the register of the synchronized write pointer (tb_dbg's skew harness), so for that time
// they differ although the crossing is empty. xing 0: TRST, the request crossing, at a phase
// where a core clock edge falls in the skew; the DM must take no request. xing 1: the DM's
// reset, the response crossing, at a phase where a TCK edge falls in it; the TCK side must
// see no answer (none was written). Both crossings are at a pointer other than 0 first.
task automatic t_xing_skew(bit xing);
  logic [31:0] v;
  logic [1:0] s;
  int unsigned takes;
  phase_name = xing ? "xing_skew_rsp" : "xing_skew_req";
  for (
      int unsigned i = 0;
      i < 4 && (u_dtm.u_req_cdc.rd_ptr_q == 0 || u_dtm.u_rsp_cdc.rd_ptr_q == 0);
      i++
  ) begin
    wr(DmData0, 32'h0BAD_0000 | 32'(i));
  end
  check(u_dtm.u_req_cdc.rd_ptr_q != 0 && u_dtm.u_rsp_cdc.rd_ptr_q != 0,
        "the crossings' pointers are still 0");
  core_cycles(20);
  skew_ns = xing ? u_jtag.tck_ns * 1.3 : clk_ns * 1.3;
  skew_on = 1;
  takes   = dm_takes;
  if (!xing) begin
    @(posedge clk);
    #(clk_ns * 0.7);
    u_jtag.trst_pulse(200.0);
    core_cycles(40);
    check(dm_takes == takes, $sformatf(
          "the DM took %0d requests across TRST with skew", dm_takes - takes));
    skew_on = 0;
    u_jtag.jtag_reset();
  end else begin
    rsp_quiet    = 1;
    rsp_spurious = 0;
    // between core clock edges (the skew spans a TCK edge at any phase)
    @(posedge clk);
    #(clk_ns * 0.3);
    rst_dm_raw_n = 1'b0;
    dm_reset_enter();
    core_cycles(20);
    #(clk_ns * 0.3);
    rst_dm_raw_n = 1'b1;
    @(posedge rst_dm_n);
    u_jtag.idle(40);
    check(
        rsp_spurious == 0, $sformatf(
        "the TCK side saw an answer at %0d TCK edges across the DM's reset with skew", rsp_spurious
        ));
    rsp_quiet = 0;
    skew_on   = 0;
    u_jtag.dmi_scan(2'd0, '0, '0, s, v);
    u_jtag.dmi_hard_reset();
    port_log.delete();
    wr(DmControl, Active);
  end
  core_cycles(50);
  port_log.delete();
  wr(DmData1, 32'h600D_0001);
  rd(DmData1, v);
  check(v == 32'h600D_0001, "access after the reset with skew");
  u_cov.sample_tdtm(xing ? 9 : 8);
endtask

// ---- Random DMI sequence, checked by the model only
function automatic logic [31:0] rand_progbuf_word();
  logic [31:0] menu[$];
  menu = '{
      PAddiS1,
      PAddiS1M1,
      PLdS1S2,
      PSdS1S2,
      PAddiS2_8,
      PCsrrS3Mscratch,
      PCsrwMscratchS1,
      PXorS3S1,
      PCAddiCMv,
      PFence,
      PFenceI,
      PLwS1Data0,
      PSwS1Data1,
      PJal8,
      PBeq8,
      InsnEbreak,
      PLdS1S5,
      PIllegal,
      PAddiS2One,
      PSlliS2_31,
      PFmvXDS4F2,
      PFmvDXF3S1,
      PLwS3S2_4,
      PShS4S2_6
  };
  return menu[trange(0, menu.size()-1)];
endfunction

function automatic int unsigned rand_regno();
  int unsigned csrs[$];
  csrs = '{
      CsrMstatus,
      CsrMisa,
      CsrMscratch,
      CsrMepc,
      CsrMcause,
      CsrMtval,
      CsrMhartid,
      CsrDcsr,
      CsrFcsr,
      CsrFflags,
      'h7C5,
      'hB00
  };
  case (trange(
      0, 3
  ))
    0, 1: return 'h1000 + trange(1, 31);
    2: return 'h1020 + trange(0, 31);
    default: return csrs[trange(0, csrs.size()-1)];
  endcase
endfunction

task automatic t_random(int unsigned n);
  logic [31:0] v;
  phase_name = "random";
  for (int unsigned i = 0; i < n; i++) begin
    int unsigned k;
    k = trange(0, 99);
    if (k < 6) wr(DmControl, Active | (32'h1 << DcHaltreq));
    else if (k < 9) wr(DmControl, Active);
    else if (k < 12) wr(DmControl, Active | (32'h1 << DcResumereq));
    else if (k < 13) wr(DmControl, Active | (32'h1 << DcAckhavereset));
    else if (k < 20) rd(DmStatus, v);
    else if (k < 26) rd(DmAbstractcs, v);
    else if (k < 29) wr(DmAbstractcs, 32'h700);
    else if (k < 42) begin
      int unsigned regno;
      bit w;
      bit transfer;
      bit postexec;
      regno = rand_regno();
      w = trange(0, 2) == 0;
      transfer = trange(0, 7) != 0;
      postexec = trange(0, 3) == 0;
      if (regno == CsrDcsr || regno == CsrMstatus || regno == CsrMisa) w = 0;
      wr(DmCommand, cmd_reg(regno, w, trange(0, 2) != 0, transfer, postexec));
    end else if (k < 47) wr(DmCommand, 32'(trnd()) & 32'h03FF_FFFF);
    else if (k < 55) wr(DmData0 + 7'(trange(0, 1)), 32'(trnd()));
    else if (k < 62) rd(DmData0 + 7'(trange(0, 1)), v);
    else if (k < 70) wr(DmProgbuf0 + 7'(trange(0, 7)), rand_progbuf_word());
    else if (k < 72) rd(DmProgbuf0 + 7'(trange(0, 7)), v);
    else if (k < 74) wr(DmAbstractauto, 32'(trnd()) & 32'h00FF_0003);
    else if (k < 76) rd(DmAbstractauto, v);
    else if (k < 80) wr(DmSbcs, (32'(trnd()) & 32'h001F_8000) | 32'h0040_7000);
    else if (k < 84) begin
      longint unsigned a;
      case (trange(
          0, 5
      ))
        0: a = SbaDecerrLo + 64'(trange(0, 255));
        1: a = SbaSlverrLo + 64'(trange(0, 255));
        default: a = 64'h8000_4000 + 64'(trange(0, 255));
      endcase
      wr(DmSbaddress0, 32'(a));
    end else if (k < 89) wr(DmSbdata0 + 7'(trange(0, 1)), 32'(trnd()));
    else if (k < 93) rd(DmSbdata0 + 7'(trange(0, 1)), v);
    else if (k < 95) rd(DmSbcs, v);
    else if (k < 96) rd(DmHaltsum0, v);
    else if (k < 97) begin
      wr(DmControl, Active | (32'h1 << DcHartreset) | (32'(trange(0, 1)) << DcSetresethaltreq));
      wr(DmControl, Active | (32'(trange(0, 1)) << DcClrresethaltreq));
    end else if (k < 98) begin
      wr(DmControl, Active | (32'h1 << DcNdmreset));
      wr(DmControl, Active);
    end else rd(7'(trange(0, 127)), v);
    u_cov.sample_status_of_model();
  end
  // leave the hart running and the DM clean
  wr(DmAbstractauto, 32'h0);
  wr(DmControl, Active | (32'h1 << DcClrresethaltreq));
  begin
    logic [2:0] e;
    cmd_wait(e);
  end
  rd(DmStatus, v);
  if (v[9]) resume();
  wr(DmSbcs, 32'h0040_7000);
endtask

// Four passes at different clock periods, each test called from one place (Verilator inlines
// every task call): TCK 37 ns against a 2.5 ns core clock (ratio 14.8) with every test and the
// DTM reset cases; the fastest TCK the SDC states (50 ns, ratio 20) with 10 % jitter; TCK
// 20 ns with 5 % jitter (ratio 8, faster than the SDC states: busy answers and retries); a slow
// core clock (10 ns) against a 20 ns TCK (ratio 2) with every test.
task automatic run_all();
  for (int unsigned p = 0; p < 4; p++) begin
    bit full;
    int unsigned n_rand;
    case (p)
      0: begin
        u_jtag.set_tck(37.0, 0);
        full   = 1;
        n_rand = 400;
      end
      1: begin
        u_jtag.set_tck(50.0, 10);
        full   = 0;
        n_rand = 300;
      end
      2: begin
        u_jtag.set_tck(20.0, 5);
        full   = 0;
        n_rand = 150;
      end
      default: begin
        clk_ns = 10.0;
        u_jtag.set_tck(20.0, 0);
        full   = 1;
        n_rand = 250;
      end
    endcase
    u_cov.sample_ratio(u_jtag.tck_ns, clk_ns);
    $display("[tb_dbg] pass %0d: TCK %0.1f ns, core clock %0.1f ns", p, u_jtag.tck_ns, clk_ns);
    t_examine();
    t_halt_resume();
    if (full) begin
      t_regs();
      t_cmderr();
      t_busy();
      t_progbuf();
      t_autoexec();
    end
    if (full || p == 1) t_sba();
    if (full) t_reset();
    t_dmi_busy();
    t_random(n_rand);
    if (p == 0) begin
      t_hardreset();
      t_trst();
      t_dm_reset();
      t_sba_inactive();
      t_xing_skew(0);
      t_xing_skew(1);
      t_dm_reset_parked(0);
      t_dm_reset_parked(1);
    end
  end
  clk_ns = 2.5;
  u_jtag.set_tck(37.0, 0);
endtask

// ---- System-bus access lost at a reset of the bus domain
// rst_win_ni (the bus domain's reset) low for 4 to 20 core cycles, changed at core clock edges
// as its reset generator's output, while the DM holds a 64-bit system-bus access: kind 0
// granted with its answer owed (slave latency 2,000 cycles), kind 1 requested and not granted
// (the slave holds ready low), kind 2 started by a DMI write taken while rst_win_ni is low.
// The slave drops what it owes. For kinds 0 and 1 a read of sbcs waits at the DM's DMI port
// (dmi_hold) and is taken 8 cycles after the first edge that samples rst_win_ni low; sbbusy
// must be low and sberror 7 (the model checks it at that cycle; the test checks it too). No
// request may be granted after the reset. Then, with rst_win_ni high and sberror cleared, a
// write and a read of the same address complete with the slave's data. with_core: the core's
// reset falls and rises with rst_win_ni (a bus reset implies the core's).
int unsigned held_done = 0;
logic [31:0] held_rdata;

// Queues a DMI access with the DM's request port held; returns once it waits there.
task automatic held_access(bit write, logic [6:0] a, logic [31:0] wd);
  int unsigned n;
  dmi_hold = 1;
  fork
    begin
      logic [31:0] d;
      dmi_acc(write, a, wd, d);
      held_rdata = d;
      held_done++;
    end
  join_none
  n = 0;
  while (!dmi_req_valid && n < 20000) begin
    @(posedge clk);
    n++;
  end
  check(n < 20000, "the held DMI access never reached the DM's port");
endtask

task automatic t_sba_bus_reset_case(int unsigned kind, bit we, bit with_core);
  longint unsigned a;
  longint unsigned d;
  logic [31:0] v;
  logic [31:0] hi;
  int unsigned low;
  int unsigned go;
  int unsigned reqs0;
  int unsigned dropped0;
  int unsigned done0;
  int unsigned n;
  phase_name = $sformatf(
      "sba_bus_reset %s %s%s",
      kind == 0 ? "granted" : kind == 1 ? "waiting" : "started",
      we ? "write" : "read",
      with_core ? " with core" : ""
  );
  a = 64'h8000_5000 + 64'(8 * trange(0, 255));
  d = {32'(trnd()), 32'(trnd())};
  low = (kind == 2) ? trange(8, 20) : trange(4, 20);
  u_sba.lat_min = 2000;
  u_sba.lat_max = 2000;
  u_sba.hold_ready = kind == 1;
  wr(DmSbcs, sbcs_cfg(3, 0, !we, 0));
  wr(DmSbaddress1, 32'(a >> 32));
  if (we) wr(DmSbdata1, d[63:32]);
  reqs0 = u_sba.reqs;
  dropped0 = u_sba.dropped;
  done0 = held_done;
  if (kind != 2) begin
    if (we) wr(DmSbdata0, d[31:0]);
    else wr(DmSbaddress0, 32'(a));
    n = 0;
    while ((kind == 0 ? u_sba.reqs == reqs0 : !sba_valid) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(n < 2000, "the access did not reach the bus");
    if (kind == 0) reqs0++;
    core_cycles(trange(0, 7));
    held_access(0, DmSbcs, 32'h0);
    go = SbLostCycles;
  end else begin
    held_access(1, we ? DmSbdata0 : DmSbaddress0, we ? d[31:0] : 32'(a));
    go = trange(1, low - 4);
  end
  @(posedge clk);
  rst_win_n <= 1'b0;
  if (with_core) rst_hart_n <= 1'b0;
  fork
    begin
      repeat (low) @(posedge clk);
      rst_win_n <= 1'b1;
      if (with_core) rst_hart_n <= 1'b1;
    end
    begin
      repeat (go) @(posedge clk);
      dmi_hold <= 0;
    end
  join
  wait (held_done != done0);
  if (kind != 2) v = held_rdata;
  else rd(DmSbcs, v);
  check(!v[21] && v[14:12] == 7, $sformatf("sbcs 0x%08h after the access was lost", v));
  u_sba.hold_ready = 0;
  core_cycles(50);
  check(u_sba.reqs == reqs0, "a lost access was granted after the bus reset");
  if (kind == 0) check(u_sba.dropped == dropped0 + 1, "the slave did not drop the owed answer");
  u_cov.sample_bus_rst(kind, we);
  // the next write and read of the same address complete
  u_sba.lat_min = 0;
  u_sba.lat_max = 12;
  wr(DmSbcs, sbcs_cfg(3, 0, 0, 0) | 32'h7000);
  wr(DmSbaddress0, 32'(a));
  d = {32'(trnd()), 32'(trnd())};
  wr(DmSbdata1, d[63:32]);
  wr(DmSbdata0, d[31:0]);
  sb_wait(v);
  check(v[14:12] == 0, $sformatf("sberror %0d on the write after the bus reset", v[14:12]));
  for (int b = 0; b < 8; b++) begin
    check(u_sba.rd_byte(a + 64'(b)) == d[8*b+:8], $sformatf(
          "byte %0d of the write after the bus reset", b));
  end
  wr(DmSbcs, sbcs_cfg(3, 0, 1, 0));
  wr(DmSbaddress0, 32'(a));
  sb_wait(v);
  check(v[14:12] == 0, $sformatf("sberror %0d on the read after the bus reset", v[14:12]));
  rd(DmSbdata0, v);
  rd(DmSbdata1, hi);
  check({hi, v} == d, $sformatf("read 0x%08h_%08h after the bus reset, wrote 0x%016h", hi, v, d));
  if (with_core) wr(DmControl, Active | (32'h1 << DcAckhavereset));
endtask

task automatic t_sba_bus_reset();
  $display("[tb_dbg] before sba_bus_reset: %0d errors",
           errs + model.errors + u_jtag.errors + u_hart.errors + u_sba.errors);
  for (int unsigned round = 0; round < 2; round++) begin
    for (int unsigned kind = 0; kind < 3; kind++) begin
      t_sba_bus_reset_case(kind, 0, round == 1);
      t_sba_bus_reset_case(kind, 1, round == 0);
    end
  end
  wr(DmSbcs, 32'h0040_7000);
endtask
