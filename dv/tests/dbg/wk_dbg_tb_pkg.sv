// wk_dbg_tb_pkg: definitions of the debugger side of the top-level debug tests, written from
// the RISC-V External Debug Support specification (version 1.0) and doc/debug.rst: the Debug
// Module's register addresses and fields, the abstract-command and trigger encodings, the
// instruction encodings the debugger puts into the program buffer, the sequence numbers that
// programs request through the testbench device (dv/tests/cases/common/wk_dbg.h mirrors them)
// and the model of the DM's read-only registers that the sequences expect.
package wk_dbg_tb_pkg;

  // ---------------------------------------------------------------------------------------
  // DM registers (DMI addresses)
  // ---------------------------------------------------------------------------------------
  localparam logic [6:0] DmData0 = 7'h04;
  localparam logic [6:0] DmData1 = 7'h05;
  localparam logic [6:0] DmControl = 7'h10;
  localparam logic [6:0] DmStatus = 7'h11;
  localparam logic [6:0] DmHartinfo = 7'h12;
  localparam logic [6:0] DmAbstractcs = 7'h16;
  localparam logic [6:0] DmCommand = 7'h17;
  localparam logic [6:0] DmAbstractauto = 7'h18;
  localparam logic [6:0] DmProgbuf0 = 7'h20;
  localparam logic [6:0] DmAuthdata = 7'h30;
  localparam logic [6:0] DmSbcs = 7'h38;
  localparam logic [6:0] DmSbaddress0 = 7'h39;
  localparam logic [6:0] DmSbaddress1 = 7'h3A;
  localparam logic [6:0] DmSbdata0 = 7'h3C;
  localparam logic [6:0] DmSbdata1 = 7'h3D;
  localparam logic [6:0] DmHaltsum0 = 7'h40;
  localparam int unsigned ProgbufWords = 8;

  // dmcontrol
  localparam int unsigned CtlDmactive = 0;
  localparam int unsigned CtlNdmreset = 1;
  localparam int unsigned CtlClrresethaltreq = 2;
  localparam int unsigned CtlSetresethaltreq = 3;
  localparam int unsigned CtlHartselloLsb = 16;
  localparam int unsigned CtlAckhavereset = 28;
  localparam int unsigned CtlHartreset = 29;
  localparam int unsigned CtlResumereq = 30;
  localparam int unsigned CtlHaltreq = 31;

  // dmstatus
  localparam int unsigned StsVersionLsb = 0;
  localparam int unsigned StsHasresethaltreq = 5;
  localparam int unsigned StsAuthbusy = 6;
  localparam int unsigned StsAuthenticated = 7;
  localparam int unsigned StsAnyhalted = 8;
  localparam int unsigned StsAllhalted = 9;
  localparam int unsigned StsAnyrunning = 10;
  localparam int unsigned StsAllrunning = 11;
  localparam int unsigned StsAnyunavail = 12;
  localparam int unsigned StsAllunavail = 13;
  localparam int unsigned StsAnynonexistent = 14;
  localparam int unsigned StsAllnonexistent = 15;
  localparam int unsigned StsAnyresumeack = 16;
  localparam int unsigned StsAllresumeack = 17;
  localparam int unsigned StsAnyhavereset = 18;
  localparam int unsigned StsAllhavereset = 19;
  localparam int unsigned StsImpebreak = 22;
  localparam int unsigned StsNdmresetpending = 24;
  localparam logic [3:0] DmVersion = 4'd3;  // version 1.0

  // abstractcs
  localparam int unsigned AcsCmderrLsb = 8;
  localparam int unsigned AcsBusy = 12;
  localparam logic [2:0] CmderrNone = 3'd0;
  localparam logic [2:0] CmderrBusy = 3'd1;
  localparam logic [2:0] CmderrNotSupported = 3'd2;
  localparam logic [2:0] CmderrException = 3'd3;
  localparam logic [2:0] CmderrHaltResume = 3'd4;
  localparam logic [2:0] CmderrBus = 3'd5;

  // sbcs
  localparam int unsigned SbAccess8 = 0;
  localparam int unsigned SbAsizeLsb = 5;
  localparam int unsigned SbErrorLsb = 12;
  localparam int unsigned SbReadondata = 15;
  localparam int unsigned SbAutoincrement = 16;
  localparam int unsigned SbAccessLsb = 17;
  localparam int unsigned SbReadonaddr = 20;
  localparam int unsigned SbBusy = 21;
  localparam int unsigned SbBusyerror = 22;
  localparam int unsigned SbVersionLsb = 29;
  localparam logic [2:0] SberrNone = 3'd0;
  localparam logic [2:0] SberrBadAddr = 3'd2;
  localparam logic [2:0] SberrAlign = 3'd3;
  localparam logic [2:0] SberrSize = 3'd4;
  localparam logic [2:0] SberrOther = 3'd7;

  // Abstract command: Access Register (cmdtype 0)
  localparam logic [2:0] Aarsize32 = 3'd2;
  localparam logic [2:0] Aarsize64 = 3'd3;
  localparam logic [2:0] Aarsize128 = 3'd4;
  localparam logic [15:0] RegnoGpr = 16'h1000;
  localparam logic [15:0] RegnoFpr = 16'h1020;

  function automatic logic [31:0] access_reg(logic [15:0] regno, logic [2:0] aarsize, bit transfer,
                                             bit write, bit postexec);
    return {8'd0, 1'b0, aarsize, 1'b0, postexec, transfer, write, regno};
  endfunction

  // ---------------------------------------------------------------------------------------
  // CSRs of debug mode and the triggers
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMisa = 12'h301;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMtval = 12'h343;
  localparam logic [11:0] CsrTselect = 12'h7A0;
  localparam logic [11:0] CsrTdata1 = 12'h7A1;
  localparam logic [11:0] CsrTdata2 = 12'h7A2;
  localparam logic [11:0] CsrDcsr = 12'h7B0;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [11:0] CsrDscratch0 = 12'h7B2;
  localparam logic [11:0] CsrDscratch1 = 12'h7B3;
  localparam logic [11:0] CsrUnmapped = 12'h7C5;  // no CSR: illegal in every mode

  // dcsr fields
  localparam int unsigned DcsrPrvLsb = 0;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrNmip = 3;
  localparam int unsigned DcsrMprven = 4;
  localparam int unsigned DcsrCauseLsb = 6;
  localparam int unsigned DcsrStoptime = 9;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;
  localparam int unsigned DcsrDebugverLsb = 28;
  localparam logic [3:0] Debugver = 4'd4;
  localparam logic [2:0] CauseEbreak = 3'd1;
  localparam logic [2:0] CauseTrigger = 3'd2;
  localparam logic [2:0] CauseHaltreq = 3'd3;
  localparam logic [2:0] CauseStep = 3'd4;
  localparam logic [2:0] CauseResethaltreq = 3'd5;
  // The fields every dcsr read is checked on: debugver, ebreak bits, stepie, cause, nmip,
  // step, prv (stopcount, stoptime and mprven are checked where a sequence wrote them).
  localparam logic [31:0] DcsrCheckMask = 32'hF000_B9CF;

  // mcontrol6 (tdata1 type 6) fields
  localparam int unsigned Mc6Load = 0;
  localparam int unsigned Mc6Store = 1;
  localparam int unsigned Mc6Execute = 2;
  localparam int unsigned Mc6U = 3;
  localparam int unsigned Mc6S = 4;
  localparam int unsigned Mc6M = 6;
  localparam int unsigned Mc6MatchLsb = 7;
  localparam int unsigned Mc6ActionLsb = 12;
  localparam int unsigned Mc6Dmode = 59;
  localparam int unsigned TdataTypeLsb = 60;

  // An mcontrol6 trigger that enters debug mode (action 1, dmode) in M, S and U on an equal
  // address: execute, load or store by the flags.
  function automatic logic [63:0] mcontrol6_debug(bit exec, bit load, bit store);
    logic [63:0] t;
    t = '0;
    t[TdataTypeLsb+:4] = 4'd6;
    t[Mc6Dmode] = 1'b1;
    t[Mc6ActionLsb+:4] = 4'd1;
    t[Mc6M] = 1'b1;
    t[Mc6S] = 1'b1;
    t[Mc6U] = 1'b1;
    t[Mc6Execute] = exec;
    t[Mc6Load] = load;
    t[Mc6Store] = store;
    return t;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Program-buffer instructions (RV64I encodings)
  // ---------------------------------------------------------------------------------------
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;
  localparam logic [31:0] InsnNop = 32'h0000_0013;
  localparam logic [31:0] InsnFence = 32'h0FF0_000F;
  localparam logic [31:0] InsnFenceI = 32'h0000_100F;
  localparam logic [31:0] InsnIllegal = 32'h0000_0000;
  localparam logic [4:0] RegS0 = 5'd8;
  localparam logic [4:0] RegS1 = 5'd9;

  // Load rd, 0(rs1) of 1 << size bytes (unsigned below 8 bytes).
  function automatic logic [31:0] insn_load(logic [4:0] rd, logic [4:0] rs1, int unsigned size);
    logic [2:0] f3;
    f3 = size >= 3 ? 3'd3 : 3'(size) | 3'd4;
    return {12'd0, rs1, f3, rd, 7'h03};
  endfunction

  // Store rs2, 0(rs1) of 1 << size bytes.
  function automatic logic [31:0] insn_store(logic [4:0] rs2, logic [4:0] rs1, int unsigned size);
    return {7'd0, rs2, rs1, 3'(size), 5'd0, 7'h23};
  endfunction

  // addi rd, rs1, imm
  function automatic logic [31:0] insn_addi(logic [4:0] rd, logic [4:0] rs1, logic [11:0] imm);
    return {imm, rs1, 3'd0, rd, 7'h13};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sequences a program requests (DBG_SEQ data[7:0]; the argument in data[63:8])
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SeqExamine = 1;  // DM registers, halt, resume, cmderr 4
  localparam int unsigned SeqGpr = 2;  // every GPR read and written, 32 and 64 bits
  localparam int unsigned SeqFpr = 3;  // every FPR read and written
  localparam int unsigned SeqCsr = 4;  // mstatus, misa, mepc, dcsr, dpc; cmderr 2 and 3
  localparam int unsigned SeqProgbuf = 5;  // memory by program buffer, its exceptions
  localparam int unsigned SeqSba = 6;  // system bus access, every size, errors
  localparam int unsigned SeqStep = 7;  // single step over the region at dbg_step_region
  localparam int unsigned SeqTrigger = 8;  // breakpoint and watchpoint triggers, action 1
  localparam int unsigned SeqEbreakOn = 9;  // dcsr.ebreakm/s/u set
  localparam int unsigned SeqExpectHalt = 10;  // wait for a halt: arg cause | prv << 4
  localparam int unsigned SeqResetHalt = 11;  // arg 0 hartreset, 1 ndmreset, with resethaltreq
  localparam int unsigned SeqReset = 12;  // arg 0 hartreset, 1 ndmreset, no halt
  localparam int unsigned SeqHaltWfi = 13;  // haltreq while the hart waits in wfi
  localparam int unsigned SeqHaltQch = 14;  // quiesce requests while halted and with haltreq
  localparam int unsigned SeqSbaReset = 15;  // system bus read across a reset of the core alone
  localparam int unsigned SeqDmReset = 16;  // rst_dm_ni while parked: arg 1 during a line read
  localparam int unsigned SeqQchSba = 18;  // system bus accesses asked for in Q_STOPPED
  // SeqExpectHalt: after the checks, the debugger steps dpc over the ebreak (bit 8 of arg)
  // and clears the triggers (bit 9).
  localparam int unsigned ExpectSkipEbreak = 8;
  localparam int unsigned ExpectClearTriggers = 9;

  // ---------------------------------------------------------------------------------------
  // Model of the DM's constant registers (doc/debug.rst, Debug Module)
  // ---------------------------------------------------------------------------------------
  // hartinfo: nscratch 2, dataaccess 1, datasize 2, dataaddr 0x3C0
  localparam logic [31:0] HartinfoExp = 32'h0021_23C0;
  // abstractcs when idle without error: progbufsize 8, datacount 2
  localparam logic [31:0] AbstractcsIdle = 32'h0800_0002;
  // sbcs after the DM's reset: sbversion 1, sbaccess 2 (32 bits), sbasize 56, accesses of 8,
  // 16, 32 and 64 bits
  localparam logic [31:0] SbcsReset = 32'h2004_070F;
  // misa of wk_core (doc/registers.rst)
  localparam logic [63:0] MisaExp = 64'h8000_0000_0014_112D;

  // The expected dmstatus of hart 0 (hartsel 0) or of a nonexistent hart.
  function automatic logic [31:0] dmstatus_exp(bit halted, bit running, bit unavail, bit resumeack,
                                               bit havereset, bit nonexistent, bit ndmresetpending);
    logic [31:0] s;
    s = '0;
    s[StsVersionLsb+:4] = DmVersion;
    s[StsHasresethaltreq] = 1'b1;
    s[StsAuthenticated] = 1'b1;
    s[StsImpebreak] = 1'b1;
    s[StsNdmresetpending] = ndmresetpending;
    if (nonexistent) begin
      s[StsAnynonexistent] = 1'b1;
      s[StsAllnonexistent] = 1'b1;
    end else begin
      s[StsAnyhalted] = halted;
      s[StsAllhalted] = halted;
      s[StsAnyrunning] = running;
      s[StsAllrunning] = running;
      s[StsAnyunavail] = unavail;
      s[StsAllunavail] = unavail;
      s[StsAnyresumeack] = resumeack;
      s[StsAllresumeack] = resumeack;
      s[StsAnyhavereset] = havereset;
      s[StsAllhavereset] = havereset;
    end
    return s;
  endfunction

endpackage
