// dbg_tb_model_pkg: transaction-level reference model of the Debug Module (RISC-V External
// Debug Support 1.0 as doc/debug.rst specifies it), written from the specification.
// Inputs are the events seen at the DM's ports, in core cycles: DMI requests with their
// answers, the hart model's window accesses and state snapshots, the hart's reset state, and
// the system-bus requests and responses. The model predicts every DMI answer, every value the
// hart reads from the window (WHERETO, program buffer, data, flags), every system-bus request,
// the hart-control outputs, and the hart's registers after each abstract command (the
// transfer and the program buffer executed on its own copy of the hart, dbg_iss).
// Where the order of a DMI request and a hart or bus event a few cycles apart is not defined
// by the specification, the model keeps both orders as hypotheses; each observation drops
// the hypotheses that disagree with it, and the test fails when none is left.
// A reset of the bus domain (rst_win_ni) ends the system-bus access the DM holds: the model
// keeps the access and its end as two hypotheses until the end's deadline, 8 core cycles after
// the reset fell.
package dbg_tb_model_pkg;

  import dbg_tb_pkg::*;

  localparam int unsigned OrderWindow = 3;  // core cycles within which two events may swap
  // A system-bus access held when rst_win_ni falls has ended (sbbusy low) for a DMI access
  // taken this many cycles after the first edge that samples rst_win_ni low (the end within
  // 8 core cycles of the fall, the DMI read answering the state of the cycle before it takes).
  localparam int unsigned SbLostCycles = 8;
  // rst_win_ni reaches the DM through a two-flop synchronizer: an access started up to this
  // many cycles after rst_win_ni is sampled high again may still be ended as lost.
  localparam int unsigned SbSyncCycles = 3;

  typedef enum int {
    EvDmi,       // DMI request (op, addr, wdata) and its answer (rdata, resp)
    EvWinRead,   // hart read from the window (dev or line), observed data
    EvWinWrite,  // hart write to the window
    EvEntry,     // hart entered debug mode (snapshot before the ROM runs)
    EvCmdEnd,    // ebreak or exception outside the ROM: end of an abstract program or progbuf
    EvResume,    // dret executed (snapshot after it)
    EvInReset,   // core_dm_in_reset changed (value in wdata[0])
    EvSbaReq,    // system-bus request at the DM port
    EvSbaRsp,    // system-bus response at the DM port
    EvBusReset   // rst_win_ni sampled changed at a core clock edge (value in data[0])
  } ev_kind_e;

  class dbg_ev;
    longint unsigned         cyc;
    ev_kind_e                kind;
    bit                      done;  // answer or data complete
    // DMI
    logic            [  1:0] op;
    logic            [  6:0] addr;
    logic            [ 31:0] wdata;
    logic            [ 31:0] rdata;
    logic            [  1:0] resp;
    // window / bus access
    longint unsigned         paddr;
    int unsigned             size;  // bytes; 64 for a line read
    bit                      we;
    longint unsigned         data;
    logic            [511:0] line;
    bit                      exc;
    dbg_iss                  snap;
    longint unsigned         ram[longint unsigned];  // the hart's RAM words at the snapshot
    int unsigned             seq;  // order of arrival
    function bit is_dmi();
      return kind == EvDmi;
    endfunction

    function string text();
      case (kind)
        EvDmi:
        return $sformatf(
            "%0d DMI %s 0x%02h w 0x%08h r 0x%08h",
            cyc,
            op == 2 ? "write" : op == 1 ? "read" : "nop",
            addr,
            wdata,
            rdata
        );
        EvWinRead: return $sformatf("%0d hart read 0x%03h size %0d", cyc, paddr, size);
        EvWinWrite:
        return $sformatf("%0d hart write 0x%03h size %0d 0x%0h", cyc, paddr, size, data);
        EvEntry: return $sformatf("%0d hart entry", cyc);
        EvCmdEnd: return $sformatf("%0d hart command end exc %0d", cyc, exc);
        EvResume: return $sformatf("%0d hart dret to 0x%0h", cyc, snap.pc);
        EvInReset: return $sformatf("%0d hart in reset %0d", cyc, data[0]);
        EvSbaReq: return $sformatf("%0d SBA request we %0d 0x%0h size %0d", cyc, we, paddr, size);
        EvBusReset: return $sformatf("%0d bus domain reset input %0d", cyc, data[0]);
        default: return $sformatf("%0d SBA response %0d 0x%0h", cyc, resp, data);
      endcase
    endfunction
  endclass

  // Events in arrival order, filled by the testbench's monitors.
  dbg_ev ev_q[$];
  int unsigned ev_seq = 0;
  longint unsigned cycle = 0;

  function automatic void push_ev(dbg_ev e);
    e.cyc = cycle;
    e.seq = ev_seq++;
    ev_q.push_back(e);
  endfunction

  // A level change seen by a monitor (EvInReset, EvBusReset): the new level in data[0],
  // complete when pushed.
  function automatic void push_level_ev(ev_kind_e kind, bit level);
    dbg_ev e = new();
    e.kind = kind;
    e.data = 64'(level);
    push_ev(e);
    e.done = 1;
  endfunction

  // Equal in the bits of mask (the simulator is two-state: unknown bits are masked out).
  function automatic bit match32(logic [31:0] obs, logic [31:0] exp, logic [31:0] mask = '1);
    return ((obs ^ exp) & mask) == 0;
  endfunction

  function automatic bit match64(logic [63:0] obs, logic [63:0] exp);
    return match32(obs[31:0], exp[31:0]) && match32(obs[63:32], exp[63:32]);
  endfunction

  // ==========================================================================================
  // One hypothesis of the DM's state.
  // ==========================================================================================
  class dm_hyp;
    // dmcontrol and hart control
    bit dmactive;
    bit ndmreset;
    bit hartreset;
    bit haltreq;
    bit resethaltreq;
    logic [19:0] hartsel;
    // hart state as the DM knows it
    logic halted;
    logic resumeack;
    bit resumeack_known;
    bit whereto_known;
    logic [31:0] msk;  // bits of the DMI answer that the model knows
    logic havereset;
    bit in_reset;
    bit resume_flag;
    int unsigned ndm_pend;  // 1 after ndmreset cleared until the hart was in reset, 2 in it
    // abstract commands
    bit busy;
    logic [2:0] cmderr;
    logic [31:0] command;
    logic [1:0] autodata;
    logic [7:0] autoprog;
    int unsigned phase;  // 0 idle, 1 go set (until GOING), 2 running (until HALTED, EXCEPTION)
    logic [31:0] data[2];
    logic [31:0] progbuf[8];
    logic [31:0] whereto;
    bit exp_exc;  // expected outcome of the running command
    logic [31:0] exp_data[2];
    dbg_iss arch;  // the hart's registers as they must be (null: not known)
    dbg_iss golden;  // the hart's registers after the running command
    longint unsigned ram[longint unsigned];  // hart RAM words written in debug mode
    longint unsigned ram_golden[longint unsigned];
    // system bus
    logic [2:0] sbaccess;
    bit sbreadonaddr;
    bit sbreadondata;
    bit sbautoincrement;
    bit sbbusyerror;
    logic [2:0] sberror;
    logic [63:0] sbaddress;
    logic [63:0] sbdata;
    bit sbbusy;
    int unsigned sb_state;  // 0 idle, 1 request expected, 2 on the bus
    bit sb_drop;  // result dropped (dmactive cleared while on the bus)
    bit sb_we;
    logic [63:0] sb_addr;
    int unsigned sb_size;
    logic [63:0] sb_wdata;
    logic [7:0] sbmem[longint unsigned];
    bit bus_rst;  // rst_win_ni low: the bus domain is in reset
    longint unsigned bus_rel_cyc;  // cycle at which rst_win_ni was sampled high again
    bit sb_lost;  // the access is lost to a bus reset: the DM ends it by sb_lost_by
    longint unsigned sb_lost_by;
    bit sb_maybe_lost;  // the access started just after the bus reset: lost or not
    longint unsigned now;  // cycle of the event being applied
    bit orphan;  // a command was running when dmactive fell: the hart finishes it
    string why;  // why this hypothesis failed

    function new();
      por();
    endfunction

    // State after the DM's power-on reset (rst_dm_ni).
    function void por();
      dmactive = 0;
      in_reset = 0;
      sbbusy = 0;
      sb_state = 0;
      sb_drop = 0;
      sb_lost = 0;
      sb_maybe_lost = 0;
      arch = null;
      golden = null;
      inactive();
    endfunction

    // The DM's reset (rst_dm_ni) while the hart runs on: the DM starts again, the hart keeps
    // its registers (the copy in arch and golden), the bus domain its reset input.
    function void dm_reset();
      dbg_iss a;
      dbg_iss g;
      a = arch;
      g = golden;
      por();
      arch   = a;
      golden = g;
    endfunction

    // The DM ends a lost access: no answer comes, sberror 7 (other) if it was 0.
    function void sb_lost_end();
      sb_lost  = 0;
      sb_state = 0;
      sbbusy   = 0;
      sb_drop  = 0;
      if (sberror == 0) sberror = 3'd7;
    endfunction

    // rst_win_ni sampled low (fall) or high again.
    function void bus_reset(bit low);
      bus_rst = low;
      if (!low) bus_rel_cyc = now;
      else if (sb_state != 0 && !sb_lost) begin
        sb_lost = 1;
        sb_lost_by = now + 64'(SbLostCycles);
      end
    endfunction

    // dmactive 0: every register but dmactive at its reset value.
    function void inactive();
      orphan = busy || phase != 0;
      ndmreset = 0;
      hartreset = 0;
      haltreq = 0;
      resethaltreq = 0;
      hartsel = 0;
      halted = 0;  // the DM learns it again from the park loop's HALTED writes
      resumeack = 0;
      resumeack_known = 0;
      havereset = 1;
      resume_flag = 0;
      ndm_pend = 0;
      busy = 0;
      cmderr = 0;
      command = 0;
      autodata = 0;
      autoprog = 0;
      phase = 0;
      data[0] = 0;
      data[1] = 0;
      foreach (progbuf[i]) progbuf[i] = 0;
      whereto = '0;
      whereto_known = 0;
      sbaccess = 3'd2;
      sbreadonaddr = 0;
      sbreadondata = 0;
      sbautoincrement = 0;
      sbbusyerror = 0;
      sberror = 0;
      sbaddress = 0;
      sbdata = 0;
      if (sb_state != 0) sb_drop = 1;
    endfunction

    function dm_hyp clone();
      dm_hyp c;
      c = new();
      c.dmactive = dmactive;
      c.ndmreset = ndmreset;
      c.hartreset = hartreset;
      c.haltreq = haltreq;
      c.resethaltreq = resethaltreq;
      c.hartsel = hartsel;
      c.halted = halted;
      c.resumeack = resumeack;
      c.resumeack_known = resumeack_known;
      c.whereto_known = whereto_known;
      c.havereset = havereset;
      c.in_reset = in_reset;
      c.resume_flag = resume_flag;
      c.ndm_pend = ndm_pend;
      c.busy = busy;
      c.cmderr = cmderr;
      c.command = command;
      c.autodata = autodata;
      c.autoprog = autoprog;
      c.phase = phase;
      c.data = data;
      c.progbuf = progbuf;
      c.whereto = whereto;
      c.exp_exc = exp_exc;
      c.exp_data = exp_data;
      c.arch = (arch == null) ? null : arch.clone();
      c.golden = (golden == null) ? null : golden.clone();
      c.ram = ram;
      c.ram_golden = ram_golden;
      c.sbaccess = sbaccess;
      c.sbreadonaddr = sbreadonaddr;
      c.sbreadondata = sbreadondata;
      c.sbautoincrement = sbautoincrement;
      c.sbbusyerror = sbbusyerror;
      c.sberror = sberror;
      c.sbaddress = sbaddress;
      c.sbdata = sbdata;
      c.sbbusy = sbbusy;
      c.sb_state = sb_state;
      c.sb_drop = sb_drop;
      c.sb_we = sb_we;
      c.sb_addr = sb_addr;
      c.sb_size = sb_size;
      c.sb_wdata = sb_wdata;
      c.sbmem = sbmem;
      c.bus_rst = bus_rst;
      c.bus_rel_cyc = bus_rel_cyc;
      c.sb_lost = sb_lost;
      c.sb_lost_by = sb_lost_by;
      c.sb_maybe_lost = sb_maybe_lost;
      c.now = now;
      c.orphan = orphan;
      c.why = why;
      return c;
    endfunction

    // A short key of the state that later observations depend on, to merge equal hypotheses.
    function string key();
      return $sformatf(
          {
            "%0d%0d%0d%0d%0d%05h%b%b%b%0d%0d%0d%0d%b%08h%02h%0d%08h%08h%0d%0d%b%b%0d%016h%016h%0d",
            "%0d%0d%0d"
          },
          dmactive,
          ndmreset,
          hartreset,
          haltreq,
          resethaltreq,
          hartsel,
          halted,
          resumeack,
          havereset,
          in_reset,
          resume_flag,
          ndm_pend,
          busy,
          cmderr,
          command,
          {
            autoprog, autodata
          },
          phase,
          data[0],
          data[1],
          exp_exc,
          sb_state,
          sberror,
          sbbusyerror,
          sbbusy,
          sbaddress,
          sbdata,
          sb_drop,
          bus_rst,
          sb_lost,
          sb_lost ? sb_lost_by : 0
      );
    endfunction

    function bit sel0();
      return hartsel == 0;
    endfunction

    // ---- Hart-control outputs
    function logic [4:0] outputs();
      // {dmactive, ndmreset, core reset, resethaltreq, haltreq}
      return {dmactive, ndmreset, ndmreset | hartreset, resethaltreq, dmactive & haltreq};
    endfunction

    // ---- DMI reads
    function logic [31:0] rd_dmcontrol();
      logic [31:0] v;
      v = '0;
      v[DcHartreset] = hartreset;
      v[25:16] = hartsel[9:0];
      v[15:6] = hartsel[19:10];
      v[DcNdmreset] = ndmreset;
      v[DcDmactive] = dmactive;
      return v;
    endfunction

    function logic [31:0] rd_dmstatus();
      logic [31:0] v;
      logic h;
      logic r;
      logic u;
      logic ra;
      logic hr;
      v = '0;
      v[3:0] = 4'd3;
      v[5] = 1;  // hasresethaltreq
      v[7] = 1;  // authenticated
      v[22] = 1;  // impebreak
      u = in_reset;
      h = in_reset ? 1'b0 : halted;
      r = in_reset ? 1'b0 : !halted;
      ra = resumeack;
      hr = havereset;
      if (!sel0()) begin
        v[15:14] = 2'b11;
      end else begin
        v[13:12] = {2{u}};
        v[11:10] = {2{r}};
        v[9:8]   = {2{h}};
        v[17:16] = {2{ra}};
        if (!resumeack_known) msk[17:16] = 2'b00;
        v[19:18] = {2{hr}};
      end
      v[24] = ndmreset || ndm_pend != 0;
      return v;
    endfunction

    function logic [31:0] rd_abstractcs();
      logic [31:0] v;
      v = '0;
      v[28:24] = 5'd8;
      v[12] = busy;
      v[10:8] = cmderr;
      v[3:0] = 4'd2;
      return v;
    endfunction

    function logic [31:0] rd_sbcs();
      logic [31:0] v;
      v = '0;
      v[31:29] = 3'd1;
      v[22] = sbbusyerror;
      v[21] = sbbusy;
      v[20] = sbreadonaddr;
      v[19:17] = sbaccess;
      v[16] = sbautoincrement;
      v[15] = sbreadondata;
      v[14:12] = sberror;
      v[11:5] = 7'd56;
      v[3:0] = 4'hF;
      return v;
    endfunction

    function void set_cmderr(logic [2:0] e);
      if (cmderr == 0) cmderr = e;
    endfunction

    // ---- Abstract commands
    function bit cmd_unsupported(logic [31:0] c);
      if (c[31:24] != 0) return 1;
      if (c[19]) return 1;  // aarpostincrement
      if (c[17] && (c[22:20] != 3'd2 && c[22:20] != 3'd3)) return 1;
      if (c[17] && c[15:0] > 16'h103F) return 1;
      return 0;
    endfunction

    // A command write, or an autoexec of the stored command (not busy, checked by the caller).
    function void start_command(logic [31:0] c, bit auto);
      if (cmderr != 0) return;
      if (!auto) command = c;
      if (cmd_unsupported(c)) begin
        set_cmderr(3'd2);
        return;
      end
      if (!sel0() || in_reset || !halted) begin
        set_cmderr(3'd4);
        return;
      end
      if (!c[17] && !c[18]) return;  // neither transfer nor postexec
      busy = 1;
      phase = 1;
      whereto = c[17] ? 32'h0400_006F : 32'h0600_006F;  // jal zero, 0x340 / 0x360
      whereto_known = 1;
      predict_command(c);
    endfunction

    // The expected effect of the command on the hart: the transfer, then the program buffer.
    function void predict_command(logic [31:0] c);
      bit wr;
      bit w64;
      int unsigned regno;
      longint unsigned v;
      logic [63:0] d;
      exp_data = data;
      exp_exc  = 0;
      if (arch == null) begin
        golden = null;
        return;
      end
      golden = arch.clone();
      ram_golden = ram;
      wr = c[16];
      w64 = c[22:20] == 3'd3;
      regno = c[15:0];
      d = {data[1], data[0]};
      if (c[17]) begin
        if (regno >= 'h1000 && regno < 'h1020) begin
          if (wr) golden.set_x(regno - 'h1000, w64 ? d : 64'(sx(64'(d[31:0]), 32)));
          else v = golden.x[regno-'h1000];
        end else if (regno >= 'h1020) begin
          if (!golden.fs_on()) begin
            exp_exc = 1;
            return;
          end
          if (wr) begin
            golden.f[regno-'h1020] = w64 ? d : {32'hFFFF_FFFF, d[31:0]};
            golden.mstatus[14:13]  = 2'b11;
          end else v = golden.f[regno-'h1020];
        end else begin
          // csrw dscratch1, s0; csrr/csrw through s0; csrr s0, dscratch1
          longint unsigned s0;
          s0 = golden.x[8];
          golden.dscratch1 = s0;
          if (regno == CsrDscratch0 || regno == CsrDscratch1) begin
            // the ROM and the abstract program hold s0 there
            if (!wr) v = s0;
            else if (regno == CsrDscratch1) golden.x[8] = w64 ? d : 64'(sx(64'(d[31:0]), 32));
          end else if (!golden.csr_exists(regno)) begin
            if (wr) golden.x[8] = w64 ? d : 64'(sx(64'(d[31:0]), 32));
            exp_exc = 1;
            return;
          end else if (wr) begin
            if (regno[11:10] == 2'b11 || !golden.csr_write(
                    regno, w64 ? d : 64'(sx(64'(d[31:0]), 32))
                )) begin
              golden.x[8] = w64 ? d : 64'(sx(64'(d[31:0]), 32));
              exp_exc = 1;
              return;
            end
          end else v = golden.csr_read(regno);
        end
        if (!wr) begin
          exp_data[0] = v[31:0];
          if (w64) exp_data[1] = v[63:32];
        end
      end
      if (c[18]) run_progbuf();
    endfunction

    // The program buffer on the golden copy: from 0x360 to an ebreak or an exception.
    function void run_progbuf();
      dec_t d;
      iss_res_e r;
      logic [31:0] w;
      golden.pc = WinProgbuf;
      for (int n = 0; n < 100000; n++) begin
        if (!fetch32(golden.pc, w)) begin
          why = "program buffer runs outside its words";
          exp_exc = 1;
          return;
        end
        if (w[1:0] == 2'b11) d = decode32(w);
        else d = decode16(w[15:0]);
        r = golden.exec(d, w[1:0] == 2'b11 ? 4 : 2);
        if (r == IssMem) begin
          longint unsigned a;
          a = golden.mem_addr;
          if ((a & 64'(golden.mem_size - 1)) != 0) begin
            void'(golden.take_exc(golden.mem_we ? 6 : 4));
            r = IssExc;
          end else if (a >= WinData && a + 64'(golden.mem_size) <= WinData + 8) begin
            logic [63:0] dv;
            int unsigned sh;
            dv = {exp_data[1], exp_data[0]};
            sh = 8 * int'(a - WinData);
            if (golden.mem_we) begin
              for (int b = 0; b < golden.mem_size; b++)
              dv[8*(b+sh/8)+:8] = golden.mem_wdata[8*b+:8];
              exp_data[0] = dv[31:0];
              exp_data[1] = dv[63:32];
              golden.finish_store();
            end else golden.finish_load(dv >> sh);
          end else if (hart_ram(a, golden.mem_size)) begin
            longint unsigned wa;
            longint unsigned wv;
            int unsigned sh;
            wa = a & ~64'h7;
            sh = 8 * int'(a & 7);
            wv = ram_golden.exists(wa) ? ram_golden[wa] : ram_init(wa);
            if (golden.mem_we) begin
              for (int b = 0; b < golden.mem_size; b++) wv[8*b+sh+:8] = golden.mem_wdata[8*b+:8];
              ram_golden[wa] = wv;
              golden.finish_store();
            end else golden.finish_load(wv >> sh);
          end else begin
            void'(golden.take_exc(golden.mem_we ? ExcStoreFault : ExcLoadFault));
            r = IssExc;
          end
        end
        if (r == IssExc) begin
          exp_exc = 1;
          return;
        end
        if (r == IssEbreakDbg) return;
        if (r == IssDret) begin
          why = "dret in the program buffer";
          exp_exc = 1;
          return;
        end
      end
      why = "program buffer does not end";
    endfunction

    // Fetch from the program buffer and the impebreak; 0 outside them.
    function bit fetch32(longint unsigned pc, output logic [31:0] insn);
      logic [15:0] lo;
      logic [15:0] hi;
      insn = '0;
      if (!fetch16(pc, lo)) return 0;
      insn = {16'h0, lo};
      if (lo[1:0] != 2'b11) return 1;
      if (!fetch16(pc + 2, hi)) return 0;
      insn = {hi, lo};
      return 1;
    endfunction

    function bit fetch16(longint unsigned pc, output logic [15:0] p);
      logic [31:0] w;
      p = '0;
      if (pc >= WinProgbuf && pc < WinImpebreak) w = progbuf[(pc-WinProgbuf)/4];
      else if (pc >= WinImpebreak && pc < WinImpebreak + 4) w = InsnEbreak;
      else return 0;
      p = pc[1] ? w[31:16] : w[15:0];
      return 1;
    endfunction

    // ---- DMI access (the answer in rdata is checked; 0 when it disagrees)
    function bit dmi(logic [1:0] op, logic [6:0] a, logic [31:0] wd, logic [31:0] rd,
                     logic [1:0] resp);
      logic [31:0] exp;
      bit w;
      w   = op == 2'd2;
      exp = 32'h0;
      msk = '1;
      if (resp != 2'd0) begin
        why = $sformatf("DMI answer status %0d", resp);
        return 0;
      end
      if (op == 2'd0) return match32(rd, 32'h0) || fail_rd(a, rd, 32'h0);
      if (!dmactive && a != DmControl) begin
        // held in reset: writes ignored, registers read their reset values
        if (w) return 1;
        case (a)
          DmStatus: exp = rd_dmstatus();
          DmHartinfo: exp = 32'h0021_23C0;
          DmAbstractcs: exp = rd_abstractcs();
          DmSbcs: exp = rd_sbcs();
          default: exp = 32'h0;
        endcase
        if (!match32(rd, exp, msk)) return fail_rd(a, rd, exp);
        return 1;
      end
      case (a)
        DmControl: begin
          exp = rd_dmcontrol();
          if (w) dmcontrol_write(wd);
        end
        DmStatus: exp = rd_dmstatus();
        DmHartinfo: exp = 32'h0021_23C0;  // nscratch 2, dataaccess, datasize 2, dataaddr 0x3C0
        DmHaltsum0: exp = {31'h0, (hartsel[19:5] == 0) && !in_reset && halted};
        DmAbstractcs: begin
          exp = rd_abstractcs();
          if (w) begin
            if (busy) set_cmderr(3'd1);
            else cmderr = cmderr & ~wd[10:8];
          end
        end
        DmCommand: begin
          exp = 32'h0;
          if (w) begin
            if (busy) set_cmderr(3'd1);
            else start_command(wd, 0);
          end
        end
        DmAbstractauto: begin
          exp = {8'h0, autoprog, 14'h0, autodata};
          if (w) begin
            if (busy) set_cmderr(3'd1);
            else begin
              autoprog = wd[23:16];
              autodata = wd[1:0];
            end
          end
        end
        DmData0, DmData1, DmProgbuf0, DmProgbuf0 + 1, DmProgbuf0 + 2, DmProgbuf0 + 3,
        DmProgbuf0 + 4, DmProgbuf0 + 5, DmProgbuf0 + 6, DmProgbuf0 + 7: begin
          bit is_data;
          int unsigned idx;
          bit auto;
          is_data = a == DmData0 || a == DmData1;
          idx = is_data ? a - DmData0 : a - DmProgbuf0;
          exp = is_data ? data[idx] : progbuf[idx];
          if (busy) set_cmderr(3'd1);
          else begin
            if (w) begin
              if (is_data) data[idx] = wd;
              else progbuf[idx] = wd;
            end
            auto = is_data ? autodata[idx] : autoprog[idx];
            if (auto) start_command(command, 1);
          end
        end
        DmSbcs: begin
          exp = rd_sbcs();
          if (w) begin
            if (wd[22]) sbbusyerror = 0;
            sberror = sberror & ~wd[14:12];
            sbreadonaddr = wd[20];
            sbaccess = wd[19:17];
            sbautoincrement = wd[16];
            sbreadondata = wd[15];
          end
        end
        DmSbaddress0, DmSbaddress1: begin
          exp = (a == DmSbaddress0) ? sbaddress[31:0] : {8'h0, sbaddress[55:32]};
          if (a == DmSbaddress1) msk = 32'h00FF_FFFF;
          if (w) begin
            if (sbbusy) sbbusyerror = 1;
            else if (a == DmSbaddress1) sbaddress[63:32] = {8'h0, wd[23:0]};
            else begin
              sbaddress[31:0] = wd;
              if (sberror == 0 && !sbbusyerror && sbreadonaddr) sba_start(0);
            end
          end
        end
        DmSbdata0, DmSbdata1: begin
          exp = (a == DmSbdata0) ? sbdata[31:0] : sbdata[63:32];
          if (sbbusy) sbbusyerror = 1;
          else if (sberror == 0 && !sbbusyerror) begin
            if (w) begin
              if (a == DmSbdata0) begin
                sbdata[31:0] = wd;
                sba_start(1);
              end else sbdata[63:32] = wd;
            end else if (a == DmSbdata0 && sbreadondata) sba_start(0);
          end
        end
        default: exp = 32'h0;  // authdata, unimplemented addresses
      endcase
      if (!w && !match32(rd, exp, msk)) return fail_rd(a, rd, exp);
      if (w && rd !== 32'h0) return fail_rd(a, rd, 32'h0);
      return 1;
    endfunction

    function bit fail_rd(logic [6:0] a, logic [31:0] rd, logic [31:0] exp);
      why = $sformatf("DMI 0x%02h reads 0x%08h, expected 0x%08h (x: any)", a, rd, exp);
      return 0;
    endfunction

    function void dmcontrol_write(logic [31:0] wd);
      bit s0;
      if (!wd[DcDmactive]) begin
        inactive();
        dmactive = 0;
        return;
      end
      if (!dmactive) begin
        dmactive = 1;  // while dmactive is 0 a write changes only dmactive
        return;
      end
      hartsel = {wd[15:6], wd[25:16]};
      s0 = hartsel == 0;
      if (ndmreset && !wd[DcNdmreset]) ndm_pend = in_reset ? 2 : 1;
      ndmreset = wd[DcNdmreset];
      if (s0) begin
        hartreset = wd[DcHartreset];
        haltreq   = wd[DcHaltreq];
        if (wd[DcAckhavereset] && !in_reset) havereset = 0;
        if (wd[DcClrresethaltreq]) resethaltreq = 0;
        else if (wd[DcSetresethaltreq]) resethaltreq = 1;
        if (wd[DcResumereq] && !wd[DcHaltreq] && halted && !in_reset && !busy) begin
          resumeack = 0;
          resumeack_known = 1;
          resume_flag = 1;
        end
      end
    endfunction

    // ---- System bus access
    function void sba_start(bit we);
      int unsigned n;
      if (sbaccess > 3'd3) begin
        sberror = 3'd4;
        return;
      end
      n = 1 << sbaccess;
      if ((sbaddress & 64'(n - 1)) != 0) begin
        sberror = 3'd3;
        return;
      end
      sbbusy   = 1;
      sb_state = 1;
      sb_drop  = 0;
      if (bus_rst) begin
        // started while the bus domain is in reset: lost
        sb_lost = 1;
        sb_lost_by = now + 64'(SbLostCycles);
      end else if (now <= bus_rel_cyc + 64'(SbSyncCycles)) sb_maybe_lost = 1;
      sb_we = we;
      sb_addr = sbaddress;
      sb_size = n;
      sb_wdata = sbdata;
    endfunction

    function bit sba_req(bit we, longint unsigned a, int unsigned sz, longint unsigned wd);
      longint unsigned m;
      if (sb_lost) begin
        why = $sformatf(
            "system-bus request %s 0x%0h granted after the DM lost it to a bus reset",
            we ? "write" : "read",
            a
        );
        return 0;
      end
      if (sb_state != 1) begin
        why = $sformatf("unexpected system-bus request %s 0x%0h", we ? "write" : "read", a);
        return 0;
      end
      m = (sb_size == 8) ? '1 : (64'h1 << (8 * sb_size)) - 1;
      if (we != sb_we || a != sb_addr[55:0] || sz != sb_size ||
          (we && ((wd & m) != (sb_wdata & m)))) begin
        why = $sformatf(
            "system-bus request %0d 0x%0h size %0d data 0x%0h, expected %0d 0x%0h %0d 0x%0h",
            we,
            a,
            sz,
            wd,
            sb_we,
            sb_addr,
            sb_size,
            sb_wdata
        );
        return 0;
      end
      sb_state = 2;
      return 1;
    endfunction

    function bit sba_rsp(logic [1:0] resp, longint unsigned rd);
      longint unsigned exp;
      if (sb_lost) begin
        why = "system-bus response of an access lost to a bus reset";
        return 0;
      end
      if (sb_state != 2) begin
        why = "system-bus response without a request";
        return 0;
      end
      sb_state = 0;
      sbbusy   = 0;
      if (sb_drop) begin
        sb_drop = 0;
        return 1;
      end
      if (resp == AxiDecerr) sberror = 3'd2;
      else if (resp != AxiOkay) sberror = 3'd7;
      else begin
        if (sb_we) begin
          for (int b = 0; b < sb_size; b++) sbmem[sb_addr+b] = sb_wdata[8*b+:8];
        end else begin
          exp = 0;
          for (int b = 0; b < sb_size; b++)
          exp[8*b+:8] = sbmem.exists(sb_addr + b) ? sbmem[sb_addr+b] : sba_init(sb_addr + b);
          if (rd != exp) begin
            why = $sformatf("system-bus read data 0x%016h, memory holds 0x%016h", rd, exp);
            return 0;
          end
          sbdata = exp;  // zero-extended
        end
        if (sbautoincrement) sbaddress = sbaddress + 64'(sb_size);
      end
      return 1;
    endfunction

    // ---- Hart side
    function bit win_read(longint unsigned a, int unsigned n, logic [511:0] obs);
      // every byte of the access that the model knows
      for (int unsigned b = 0; b < n; b++) begin
        longint unsigned ba;
        logic [63:0] w;
        logic [7:0] exp;
        logic [7:0] km;
        ba  = a + 64'(b);
        w   = win_word(ba & ~64'h3);
        exp = w[8*(ba&3)+:8];
        km  = w[32+8*(ba&3)+:8];
        if (!match32({24'h0, obs[8*b+:8]}, {24'h0, exp}, {24'h0, km})) begin
          why = $sformatf("hart read of window byte 0x%03h gives 0x%02h, expected 0x%02h", ba,
                          obs[8*b+:8], exp);
          return 0;
        end
      end
      return 1;
    endfunction

    // {known bits, value} of the window word at wa
    function logic [63:0] win_word(longint unsigned wa);
      if (wa == WinWhereto) return {whereto_known ? 32'hFFFF_FFFF : 32'h0, whereto};
      if (wa >= WinProgbuf && wa < WinImpebreak) return {32'hFFFF_FFFF, progbuf[(wa-WinProgbuf)/4]};
      if (wa == WinImpebreak) return {32'hFFFF_FFFF, InsnEbreak};
      if (wa == WinData) return {32'hFFFF_FFFF, data[0]};
      if (wa == WinData + 4) return {32'hFFFF_FFFF, data[1]};
      if (wa == WinFlags) return {32'h0000_00FF, 24'h0, 6'h0, resume_flag, phase == 1};
      return 64'h0;
    endfunction

    function bit win_write(longint unsigned a, int unsigned n, longint unsigned wd);
      if (!dmactive) return 1;  // held in reset
      if (in_reset) return 1;  // a write that was under way when the hart's reset came
      if (a >= WinData && a + 64'(n) <= WinData + 8) begin
        logic [63:0] dv;
        dv = {data[1], data[0]};
        for (int b = 0; b < n; b++) dv[8*(int'(a-WinData)+b)+:8] = wd[8*b+:8];
        data[0] = dv[31:0];
        data[1] = dv[63:32];
        return 1;
      end
      case (a & ~64'h3)
        WinHalted: begin
          halted = 1;
          if (phase == 2) begin
            phase = 0;
            busy  = 0;
            return cmd_end_check();
          end
        end
        WinGoing: begin
          if (phase != 1 && orphan) return 1;
          if (phase != 1) begin
            why = "GOING without a command";
            return 0;
          end
          phase = 2;
        end
        WinResuming: begin
          if (!resume_flag) begin
            why = "RESUMING without a resume request";
            return 0;
          end
          resume_flag = 0;
          resumeack = 1;
          resumeack_known = 1;
          halted = 0;
        end
        WinException: begin
          if (phase == 2) begin
            set_cmderr(3'd3);
            phase = 0;
            busy  = 0;
            if (!exp_exc) begin
              why = "exception in an abstract command that the model runs without one";
              return 0;
            end
          end
        end
        default: ;
      endcase
      return 1;
    endfunction

    // The hart's command ended with ebreak: data as predicted.
    function bit cmd_end_check();
      if (!match32(data[0], exp_data[0]) || !match32(data[1], exp_data[1])) begin
        why = $sformatf(
            "data after the command 0x%08h_%08h, expected 0x%08h_%08h",
            data[1],
            data[0],
            exp_data[1],
            exp_data[0]
        );
        return 0;
      end
      return 1;
    endfunction

    // Snapshot of the hart at the ebreak or exception that ends the command.
    function bit cmd_end(dbg_iss snap, bit exc, longint unsigned ram_now[longint unsigned]);
      string d;
      if (phase != 2 && orphan) begin
        orphan = 0;
        arch = snap.clone();
        ram = ram_now;
        return 1;
      end
      if (phase != 2) begin
        why = "abstract program or program buffer ended without a running command";
        return 0;
      end
      if (exc != exp_exc) begin
        why = $sformatf(
            "command ended %s, the model expects %s",
            exc ? "by an exception" : "by ebreak",
            exp_exc ? "an exception" : "ebreak"
        );
        return 0;
      end
      if (golden != null) begin
        d = snap.diff(golden);
        if (d != "") begin
          why = {"hart registers after the command (hart/model):", d};
          return 0;
        end
        if (ram_now != ram_golden) begin
          why = "hart memory after the program buffer differs from the model";
          return 0;
        end
      end
      arch = snap.clone();
      ram  = ram_now;
      return 1;
    endfunction

    function bit resume_check(dbg_iss snap);
      string d;
      if (arch != null) begin
        dbg_iss e;
        e = arch.clone();
        e.debug = 0;
        d = snap.diff(e);
        if (d != "" || snap.pc != arch.dpc) begin
          why =
              $sformatf("hart state at dret (hart/model):%s pc 0x%0h/0x%0h", d, snap.pc, arch.dpc);
          return 0;
        end
      end
      arch = null;
      return 1;
    endfunction

    function void in_reset_change(bit v);
      in_reset = v;
      if (v) begin
        havereset = 1;
        halted = 0;
        arch = null;
        if (busy) begin
          busy  = 0;
          phase = 0;
          set_cmderr(3'd4);
        end
        resume_flag = 0;
        if (ndm_pend == 1) ndm_pend = 2;
      end else if (ndm_pend == 2) ndm_pend = 0;
    endfunction

    // Applies one event; 0 when an observation contradicts this hypothesis.
    function bit apply(dbg_ev e);
      now = e.cyc;
      if (sb_lost && now >= sb_lost_by) sb_lost_end();
      case (e.kind)
        EvDmi: return dmi(e.op, e.addr, e.wdata, e.rdata, e.resp);
        EvWinRead: return win_read(e.paddr, e.size, e.line);
        EvWinWrite: return win_write(e.paddr, e.size, e.data);
        EvEntry: begin
          arch = e.snap.clone();
          ram  = e.ram;
          return 1;
        end
        EvCmdEnd: return cmd_end(e.snap, e.exc, e.ram);
        EvResume: return resume_check(e.snap);
        EvInReset: begin
          in_reset_change(e.data[0]);
          return 1;
        end
        EvSbaReq: return sba_req(e.we, e.paddr, e.size, e.data);
        EvSbaRsp: return sba_rsp(e.resp, e.data);
        EvBusReset: begin
          bus_reset(!e.data[0]);
          return 1;
        end
        default: return 1;
      endcase
    endfunction
  endclass

  // Initial contents of untouched memory (hart RAM and SBA slave): a function of the address.
  function automatic longint unsigned ram_init(longint unsigned wa);
    return (wa * 64'h9E37_79B9_7F4A_7C15) ^ 64'h0123_4567_89AB_CDEF;
  endfunction

  function automatic logic [7:0] sba_init(longint unsigned a);
    longint unsigned v;
    v = ram_init(a & ~64'h7);
    return v[8*(a&7)+:8];
  endfunction


  // ==========================================================================================
  // dm_model: the set of hypotheses, fed from ev_q in cycle order, and the check of the
  // hart-control outputs between events.
  // ==========================================================================================
  localparam int unsigned OutLog = 8192;

  class dm_model;
    dm_hyp                 hyps    [     $];
    int unsigned           errors            = 0;
    int unsigned           forks             = 0;
    int unsigned           events            = 0;
    int unsigned           max_hyps          = 1;
    logic            [4:0] out_log [OutLog];
    longint unsigned       out_from          = 0;  // first cycle whose outputs are not checked yet

    function new();
      dm_hyp h;
      h = new();
      hyps.push_back(h);
    endfunction

    function void log_outputs(longint unsigned c, logic [4:0] v);
      out_log[c%OutLog] = v;
    endfunction

    string hist[$];  // the last events, for the error report

    function void error(string msg);
      errors++;
      if (errors <= 3) begin
        $display("[dm_model] the last events (cycle, event):");
        foreach (hist[i]) $display("[dm_model]   %s", hist[i]);
        $display("[dm_model] %0d hypotheses; the first: %s", hyps.size(), hyps[0].key());
      end
      $error("[dm_model] cycle %0d: %s", cycle, msg);
    endfunction

    // Outputs of cycles [out_from, upto) against the hypotheses; the ones that disagree go.
    function void check_outputs(longint unsigned upto);
      dm_hyp keep[$];
      if (upto <= out_from) return;
      foreach (hyps[i]) begin
        bit ok;
        ok = 1;
        for (longint unsigned c = out_from; c < upto; c++) begin
          if (out_log[c%OutLog] !== hyps[i].outputs()) ok = 0;
        end
        if (ok) keep.push_back(hyps[i]);
      end
      if (keep.size() == 0) begin
        for (longint unsigned c = out_from; c < upto; c++) begin
          if (out_log[c%OutLog] !== hyps[0].outputs()) begin
            error($sformatf(
                  {
                    "outputs {dmactive, ndmreset, reset, resethaltreq, haltreq} = %b at cycle %0d,",
                    " expected %b"
                  },
                  out_log[c%OutLog],
                  c,
                  hyps[0].outputs()
                  ));
            break;
          end
        end
        keep.push_back(hyps[0]);
      end
      hyps = keep;
      out_from = upto;
    endfunction

    // The DM's reset (rst_dm_ni): every hypothesis starts again; the hart is not reset.
    function void por();
      dm_hyp h;
      h = hyps[0];
      h.dm_reset();
      hyps.delete();
      hyps.push_back(h);
    endfunction

    // Every hypothesis through the events in this order. A lost system-bus access that has not
    // reached its deadline may end before any event (a second hypothesis each time); an access
    // that started just after a bus reset may be lost or not.
    function void apply_order(dbg_ev order[$], ref dm_hyp out[$], ref string why);
      foreach (hyps[i]) begin
        dm_hyp cur[$];
        cur.push_back(hyps[i].clone());
        foreach (order[j]) begin
          dm_hyp next[$];
          foreach (cur[k]) begin
            dm_hyp h;
            h = cur[k];
            if (h.sb_lost && order[j].cyc < h.sb_lost_by) begin
              dm_hyp ended;
              ended = h.clone();
              ended.sb_lost_end();
              apply_one(ended, order[j], next, why);
            end
            apply_one(h, order[j], next, why);
          end
          cur = next;
        end
        foreach (cur[k]) out.push_back(cur[k]);
      end
    endfunction

    function void apply_one(dm_hyp h, dbg_ev e, ref dm_hyp next[$], ref string why);
      if (!h.apply(e)) begin
        if (why == "") why = h.why;
        return;
      end
      if (h.sb_maybe_lost) begin
        dm_hyp lost;
        h.sb_maybe_lost = 0;
        lost = h.clone();
        lost.sb_lost = 1;
        lost.sb_lost_by = e.cyc + 64'(SbLostCycles);
        next.push_back(lost);
      end
      next.push_back(h);
    endfunction

    // Processes the events that can no longer be reordered with a later one.
    // flush: everything that is complete, at the end or at the DM's reset (no output check).
    function void process(longint unsigned now, bit flush = 0);
      while (ev_q.size() > 0) begin
        dbg_ev e;
        dbg_ev grp[$];
        dbg_ev side[$];
        dbg_ev dmi_ev;
        int unsigned n_dmi;
        dm_hyp out[$];
        string why;
        longint unsigned last;
        e = ev_q[0];
        if (!e.done || (!flush && now <= e.cyc + OrderWindow)) return;
        grp.push_back(e);
        for (int i = 1; i < ev_q.size(); i++) begin
          if (ev_q[i].cyc > e.cyc + OrderWindow) break;
          if (!ev_q[i].done) return;
          grp.push_back(ev_q[i]);
        end
        if (!flush) check_outputs(e.cyc);
        foreach (grp[i]) begin
          // the park loop's HALTED writes and FLAGS reads would flood the history
          if (!(grp[i].kind inside {EvWinRead, EvWinWrite}) ||
              !(grp[i].paddr inside {WinHalted, WinFlags}))
            hist.push_back(grp[i].text());
          if (hist.size() > 40) void'(hist.pop_front());
        end
        n_dmi = 0;
        foreach (grp[i]) begin
          if (grp[i].is_dmi()) begin
            n_dmi++;
            dmi_ev = grp[i];
          end else side.push_back(grp[i]);
        end
        why = "";
        if (n_dmi == 1 && side.size() > 0) begin
          // the DMI event at every place among the side events
          for (int p = 0; p <= side.size(); p++) begin
            dbg_ev order[$];
            for (int k = 0; k < side.size(); k++) begin
              if (k == p) order.push_back(dmi_ev);
              order.push_back(side[k]);
            end
            if (p == side.size()) order.push_back(dmi_ev);
            apply_order(order, out, why);
          end
          forks++;
        end else apply_order(grp, out, why);
        if (out.size() == 0) begin
          error(why);
          // go on from the arrival order, ignoring the failed check
          begin
            dm_hyp h;
            h = hyps[0].clone();
            foreach (grp[j]) void'(h.apply(grp[j]));
            out.push_back(h);
          end
        end
        // merge equal hypotheses
        hyps.delete();
        begin
          bit seen[string];
          foreach (out[i]) begin
            string k;
            k = out[i].key();
            if (!seen.exists(k)) begin
              seen[k] = 1;
              hyps.push_back(out[i]);
            end
          end
        end
        if (hyps.size() > max_hyps) max_hyps = hyps.size();
        if (hyps.size() > 16) begin
          error("more than 16 hypotheses");
          hyps = hyps[0:0];
        end
        last = grp[grp.size()-1].cyc;
        events += grp.size();
        repeat (grp.size()) void'(ev_q.pop_front());
        out_from = last + OrderWindow + 1;
      end
      if (!flush) begin
        longint unsigned upto;
        upto = now > OrderWindow ? now - OrderWindow : 0;
        if (ev_q.size() > 0 && ev_q[0].cyc < upto) upto = ev_q[0].cyc;
        check_outputs(upto);
      end
    endfunction

    // The DM's reset: what can be processed is, the rest is dropped, the model starts again.
    function void dm_reset(longint unsigned now);
      process(now, 1);
      ev_q.delete();
      por();
      out_from = now + 2 * OrderWindow + 2;
    endfunction

    // Nothing may be left: every event processed.
    function bit idle();
      return ev_q.size() == 0;
    endfunction
  endclass

endpackage
