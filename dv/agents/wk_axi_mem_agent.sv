// wk_axi_mem_agent: AXI4 slave memory model of the top-level testbench (clk_i domain).
// Sparse memory of 16-byte lines loaded from the ELF image (+elf); the testbench device
// window (wk_tb_pkg) is served here too. Every request gets a random latency; AWREADY,
// WREADY and ARREADY are random, BVALID/RVALID come with random gaps; responses of different
// IDs leave in any order, responses of one ID in request order. INCR, WRAP and FIXED bursts,
// narrow transfers with strobes. Errors: addresses of the SLVERR/DECERR windows (+axi_slverr,
// +axi_decerr, "lo-hi,..." hex) and every unmapped address answer with that response.
// Profile: +axi_profile=fast|default|slow|stress|lat8, refined by +axi_ready_pct,
// +axi_gap_pct, +axi_lat_min, +axi_lat_max, +axi_interleave (read beats of different IDs
// interleaved). lat8: always ready, no gaps, the first R beat of every read handshaken exactly
// 8 AXI cycles after its AR handshake (fixed latency), the burst's beats back to back.
// +axi_fault=rlast|bid|rstable: one slave-side protocol fault (checker self-test);
// +axi_ar_forbid=lo-hi (hex, inclusive): a read touching the range is fatal; +axi_rhold=lo-hi:N:
// such a read waits N AXI cycles (device RHOLD counts); +axi_rid_hold=id:N, +axi_bid_hold=id:N:
// reads of AXI ID id wait N AXI cycles after AR, its write responses N after the last W beat;
// +axi_wr_slverr, +axi_wr_decerr=lo-hi: write-only error windows; +axi_errb_lag=lo:hi: erroring
// write responses one by one, swept after device write responses. The device's RDERR registers
// arm one SLVERR read burst of a chosen line after a number of normal ones (the store-drain
// error program); DBG_SEQ queues a debugger sequence, DBG_DONE and DBG_REQS count the finished
// and the requested ones. W beats are accepted only for a write address already accepted.
// drain_i stops accepting new requests; idle_o is high when nothing is outstanding, balanced_o
// when every accepted request got one response. rst_ni low forgets every accepted transaction.
module wk_axi_mem_agent
  import wk_tb_pkg::*;
  import wk_cosim_pkg::*;
#(
    parameter int unsigned IdW = 4,
    parameter int unsigned AddrW = 56,
    parameter int unsigned DataW = 128,
    parameter int unsigned Stream = 1,
    parameter int unsigned MaxOutstanding = 16
) (
    // Clock and reset (AXI domain)
    input  logic               clk_i,
    input  logic               rst_ni,
    // Testbench control
    input  logic               drain_i,
    output logic               idle_o,
    output logic               balanced_o,
    // Write address channel
    input  logic [    IdW-1:0] s_axi_awid,
    input  logic [  AddrW-1:0] s_axi_awaddr,
    input  logic [        7:0] s_axi_awlen,
    input  logic [        2:0] s_axi_awsize,
    input  logic [        1:0] s_axi_awburst,
    input  logic               s_axi_awvalid,
    output logic               s_axi_awready,
    // Write data channel
    input  logic [  DataW-1:0] s_axi_wdata,
    input  logic [DataW/8-1:0] s_axi_wstrb,
    input  logic               s_axi_wlast,
    input  logic               s_axi_wvalid,
    output logic               s_axi_wready,
    // Write response channel
    output logic [    IdW-1:0] s_axi_bid,
    output logic [        1:0] s_axi_bresp,
    output logic               s_axi_bvalid,
    input  logic               s_axi_bready,
    // Read address channel
    input  logic [    IdW-1:0] s_axi_arid,
    input  logic [  AddrW-1:0] s_axi_araddr,
    input  logic [        7:0] s_axi_arlen,
    input  logic [        2:0] s_axi_arsize,
    input  logic [        1:0] s_axi_arburst,
    input  logic               s_axi_arvalid,
    output logic               s_axi_arready,
    // Read data channel
    output logic [    IdW-1:0] s_axi_rid,
    output logic [  DataW-1:0] s_axi_rdata,
    output logic [        1:0] s_axi_rresp,
    output logic               s_axi_rlast,
    output logic               s_axi_rvalid,
    input  logic               s_axi_rready
);

  localparam int unsigned LineBytes = DataW / 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;

  if (DataW != 128) begin : g_check_width
    $error("wk_axi_mem_agent models a 128-bit data bus");
  end

  typedef struct {
    logic [IdW-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    longint unsigned due;
    int unsigned beat;
    logic [1:0] resp;
    bit held;  // a read of the +axi_rhold range
    longint unsigned seq;  // AW or AR count at the address handshake
  } burst_t;

  // Memory: 16-byte lines by line address.
  logic [DataW-1:0] mem[longint unsigned];
  string elf_path;
  wk_rng rng;
  int unsigned ready_pct;
  int unsigned gap_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  bit interleave;
  string fault;
  bit fault_done = 0;
  longint unsigned cycle = 0;
  bit ar_forbid = 0;
  longint unsigned ar_forbid_lo = 0;
  longint unsigned ar_forbid_hi = 0;
  bit rhold = 0;
  longint unsigned rhold_lo = 0;
  longint unsigned rhold_hi = 0;
  longint unsigned rhold_cycles = 0;
  longint unsigned n_rhold_acc = 0;  // reads of the range accepted
  longint unsigned n_rhold_ans = 0;  // ... and answered (last beat)
  // Response holds by AXI ID (+axi_rid_hold, +axi_bid_hold)
  bit rid_hold = 0;
  logic [IdW-1:0] rid_hold_id = '0;
  longint unsigned rid_hold_cycles = 0;
  bit bid_hold = 0;
  logic [IdW-1:0] bid_hold_id = '0;
  longint unsigned bid_hold_cycles = 0;

  burst_t aw_q[$];
  burst_t b_q[$];
  burst_t ar_q[$];
  int b_sel;
  int r_sel;

  // Device registers.
  longint unsigned dev_irq_delay = 0;
  logic [63:0] dev_scratch = '0;
  longint unsigned dev_wcount = 0;  // writes to WCOUNT
  bit rderr_armed = 0;
  longint unsigned rderr_line = 0;
  longint unsigned rderr_skip = 0;
  longint unsigned bhold_until = 0;  // write responses wait until this AXI cycle (BHOLD)
  // Write-only error windows (+axi_wr_slverr, +axi_wr_decerr) and the erroring write
  // responses' lag behind a device write response (+axi_errb_lag).
  bit wr_slverr_on = 0;
  bit wr_decerr_on = 0;
  longint unsigned wr_slverr_lo = 0;
  longint unsigned wr_slverr_hi = 0;
  longint unsigned wr_decerr_lo = 0;
  longint unsigned wr_decerr_hi = 0;
  bit errb_lag_on = 0;
  int unsigned errb_lag_lo = 0;
  int unsigned errb_lag_hi = 0;
  int unsigned errb_lag = 0;  // lag of the next erroring response
  bit errb_anchored = 0;  // the oldest erroring response has its anchor
  longint unsigned errb_at = 0;  // the cycle whose edge selects it
  longint unsigned errb_seq = 0;  // AW count at the last erroring response
  longint unsigned n_errb_lagged = 0;
  string console_line = "";

  // Transaction counts.
  longint unsigned n_aw = 0;
  longint unsigned n_b = 0;
  longint unsigned n_ar = 0;
  longint unsigned n_r_bursts = 0;
  // Requests outstanding when a reset under traffic discarded them (they get no response).
  longint unsigned n_aw_dropped = 0;
  longint unsigned n_ar_dropped = 0;
  longint unsigned n_w_beats = 0;
  longint unsigned n_r_beats = 0;
  longint unsigned n_err_resp = 0;
  longint unsigned n_reordered = 0;
  longint unsigned n_loads = 0;
  longint unsigned traffic_at_load = 0;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  function automatic void configure();
    string profile;
    string slverr;
    string decerr;
    longint unsigned seed;
    int unsigned v;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed, Stream);
    if (!$value$plusargs("axi_profile=%s", profile)) profile = "default";
    if (!$value$plusargs("axi_fault=%s", fault)) fault = "none";
    case (profile)
      "fast": begin
        ready_pct = 100;
        gap_pct = 0;
        lat_min = 0;
        lat_max = 2;
        interleave = 0;
      end
      "slow": begin
        ready_pct = 40;
        gap_pct = 40;
        lat_min = 10;
        lat_max = 80;
        interleave = 0;
      end
      "stress": begin
        ready_pct = 30;
        gap_pct = 50;
        lat_min = 0;
        lat_max = 150;
        interleave = 1;
      end
      // A read whose AR handshake is at edge c has due = c + latency: its first R beat is
      // driven after edge c + latency and handshaken at edge c + latency + 1.
      "lat8": begin
        ready_pct = 100;
        gap_pct = 0;
        lat_min = 7;
        lat_max = 7;
        interleave = 0;
      end
      default: begin
        ready_pct = 70;
        gap_pct = 20;
        lat_min = 2;
        lat_max = 20;
        interleave = 0;
      end
    endcase
    if ($value$plusargs("axi_ready_pct=%d", v)) ready_pct = v;
    if ($value$plusargs("axi_gap_pct=%d", v)) gap_pct = v;
    if ($value$plusargs("axi_lat_min=%d", v)) lat_min = v;
    if ($value$plusargs("axi_lat_max=%d", v)) lat_max = v;
    if ($value$plusargs("axi_interleave=%d", v)) interleave = v != 0;
    if (lat_max < lat_min) lat_max = lat_min;
    if (ready_pct == 0) ready_pct = 1;
    if (!$value$plusargs("axi_slverr=%s", slverr)) slverr = "F0000000-F000FFFF";
    if (!$value$plusargs("axi_decerr=%s", decerr)) begin
      decerr = "F0010000-F001FFFF,20000000-2FFFFFFF";
    end
    if (wk_map_config(slverr, decerr) != 0) $fatal(1, "[axi mem] bad error window plusargs");
    $display("[axi mem] profile %s: ready %0d%%, gap %0d%%, latency %0d..%0d, interleave %0d",
             profile, ready_pct, gap_pct, lat_min, lat_max, interleave);
    if ($value$plusargs("axi_ar_forbid=%s", slverr)) begin
      if ($sscanf(slverr, "%h-%h", ar_forbid_lo, ar_forbid_hi) != 2) begin
        $fatal(1, "[axi mem] bad +axi_ar_forbid=%s", slverr);
      end
      ar_forbid = 1;
      $display("[axi mem] no read may touch %h-%h", ar_forbid_lo, ar_forbid_hi);
    end
    if ($value$plusargs("axi_rhold=%s", slverr)) begin
      if ($sscanf(slverr, "%h-%h:%d", rhold_lo, rhold_hi, rhold_cycles) != 3) begin
        $fatal(1, "[axi mem] bad +axi_rhold=%s", slverr);
      end
      rhold = 1;
      $display("[axi mem] reads of %h-%h held for %0d cycles", rhold_lo, rhold_hi, rhold_cycles);
    end
    configure_wr_err();
    configure_id_hold();
  endfunction

  function automatic void configure_id_hold();
    string arg;
    if ($value$plusargs("axi_rid_hold=%s", arg)) begin
      parse_id_hold("axi_rid_hold", arg, "reads", "AR", rid_hold_id, rid_hold_cycles);
      rid_hold = 1;
    end
    if ($value$plusargs("axi_bid_hold=%s", arg)) begin
      parse_id_hold("axi_bid_hold", arg, "writes", "WLAST", bid_hold_id, bid_hold_cycles);
      bid_hold = 1;
    end
  endfunction

  // One +<name>=id:N argument: the responses of AXI ID id ("what") answered N cycles after
  // "after" at the earliest.
  function automatic void parse_id_hold(string name, string arg, string what, string after,
                                        output logic [IdW-1:0] id_o,
                                        output longint unsigned cycles_o);
    int unsigned id;
    if ($sscanf(arg, "%d:%d", id, cycles_o) != 2 || id >= (1 << IdW)) begin
      $fatal(1, "[axi mem] bad +%s=%s", name, arg);
    end
    id_o = IdW'(id);
    $display("[axi mem] %s of ID %0d answered %0d cycles after %s at the earliest", what, id,
             cycles_o, after);
  endfunction

  function automatic void configure_wr_err();
    string arg;
    int n;
    if ($value$plusargs("axi_wr_slverr=%s", arg)) begin
      if ($sscanf(arg, "%h-%h", wr_slverr_lo, wr_slverr_hi) != 2) begin
        $fatal(1, "[axi mem] bad +axi_wr_slverr=%s", arg);
      end
      wr_slverr_on = 1;
      $display("[axi mem] writes to %h-%h answer SLVERR", wr_slverr_lo, wr_slverr_hi);
    end
    if ($value$plusargs("axi_wr_decerr=%s", arg)) begin
      if ($sscanf(arg, "%h-%h", wr_decerr_lo, wr_decerr_hi) != 2) begin
        $fatal(1, "[axi mem] bad +axi_wr_decerr=%s", arg);
      end
      wr_decerr_on = 1;
      $display("[axi mem] writes to %h-%h answer DECERR", wr_decerr_lo, wr_decerr_hi);
    end
    if ($value$plusargs("axi_errb_lag=%s", arg)) begin
      n = $sscanf(arg, "%d:%d", errb_lag_lo, errb_lag_hi);
      if (n != 2 || errb_lag_lo == 0 || errb_lag_hi < errb_lag_lo) begin
        $fatal(1, "[axi mem] bad +axi_errb_lag=%s", arg);
      end
      errb_lag_on = 1;
      errb_lag = errb_lag_lo;
      $display("[axi mem] erroring write responses %0d to %0d cycles after a device response",
               errb_lag_lo, errb_lag_hi);
    end
  endfunction

  // The bytes a read burst covers touch the range [lo, hi]
  function automatic bit ar_touches(longint unsigned addr, int unsigned len, int unsigned size,
                                    logic [1:0] burst, longint unsigned lo, longint unsigned hi);
    longint unsigned total;
    longint unsigned base;
    total = 64'(len + 1) << size;
    base  = (burst == BurstWrap) ? (addr & ~(total - 1)) : addr;
    return base <= hi && base + total - 1 >= lo;
  endfunction

  // The bytes a read burst covers touch the forbidden range (+axi_ar_forbid)
  function automatic bit ar_forbidden(longint unsigned addr, int unsigned len, int unsigned size,
                                      logic [1:0] burst);
    return ar_forbid && ar_touches(addr, len, size, burst, ar_forbid_lo, ar_forbid_hi);
  endfunction

  function automatic void load_image();
    int lines;
    longint unsigned a;
    longint unsigned lo;
    longint unsigned hi;
    mem.delete();
    if (!$value$plusargs("elf=%s", elf_path)) return;
    lines = wk_elf_open(elf_path);
    if (lines < 0) $fatal(1, "[axi mem] cannot load %s", elf_path);
    for (int i = 0; i < lines; i++) begin
      wk_elf_line(i, a, lo, hi);
      mem[a>>4] = {hi, lo};
    end
    n_loads++;
  endfunction

  initial begin
    configure();
    load_image();
  end

  // ---------------------------------------------------------------------------------------
  // Address arithmetic (AMBA AXI protocol, burst addressing)
  // ---------------------------------------------------------------------------------------
  function automatic longint unsigned beat_addr(burst_t b, int unsigned n);
    longint unsigned nbytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned wrap_lo;
    longint unsigned a;
    nbytes  = 64'd1 << b.size;
    aligned = b.addr & ~(nbytes - 1);
    if (b.burst == BurstFixed) return b.addr;
    if (n == 0) return b.addr;
    a = aligned + 64'(n) * nbytes;
    if (b.burst == BurstWrap) begin
      total   = nbytes * 64'(b.len + 1);
      wrap_lo = b.addr & ~(total - 1);
      if (a >= wrap_lo + total) a = a - total;
    end
    return a;
  endfunction

  function automatic logic [1:0] resp_of(longint unsigned addr);
    case (wk_map_kind(
        addr
    ))
      AddrMem, AddrDev: return RespOkay;
      AddrSlverr: return RespSlverr;
      default: return RespDecerr;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Testbench device
  // ---------------------------------------------------------------------------------------
  function automatic logic [63:0] dev_read(longint unsigned off);
    case (int'(off))
      RegCycle: return core_cycle;
      RegIrqLevel: return 64'(irq_level);
      RegScratch: return dev_scratch;
      RegQstatus: return 64'(q_status);
      RegBusErrIrq: return 64'(bus_error_irq);
      RegQcount: return {q_denies[31:0], q_accepts[31:0]};
      RegDbgDone: return dbg_done;
      RegRhold: return {n_rhold_ans[31:0], n_rhold_acc[31:0]};
      RegWcount: return dev_wcount;
      RegDbgReqs: return dbg_requests;
      default: return '0;
    endcase
  endfunction

  function automatic void dev_write(longint unsigned off, logic [63:0] data, logic [7:0] strb);
    wk_irq_cmd_t  cmd;
    wk_qreq_cmd_t qcmd;
    case (int'(off))
      RegConsole: begin
        for (int i = 0; i < 8; i++) begin
          if (strb[i]) begin
            if (data[8*i+:8] == 8'h0a) begin
              $display("[console] %s", console_line);
              console_line = "";
            end else begin
              console_line = {console_line, $sformatf("%c", data[8*i+:8])};
            end
            break;
          end
        end
      end
      RegIrqDelay: dev_irq_delay = data;
      RegIrqSet, RegIrqClr: begin
        cmd.delay = dev_irq_delay;
        cmd.mask  = data[IrqLines-1:0];
        cmd.set   = int'(off) == RegIrqSet;
        irq_cmd_q.push_back(cmd);
      end
      RegScratch: begin
        for (int i = 0; i < 8; i++) if (strb[i]) dev_scratch[8*i+:8] = data[8*i+:8];
      end
      RegRdErrSkip: rderr_skip = data;
      RegRdErrLine: begin
        rderr_line  = data >> 6;
        rderr_armed = 1'b1;
      end
      RegQreq: begin
        qcmd.want  = data[0];
        qcmd.delay = 0;
        qreq_cmd_q.push_back(qcmd);
      end
      RegQreqIrq: begin
        // Both commands leave the device in this cycle with the same delay, so the two core-clock
        // agents apply them at the same core edge.
        qcmd.want  = 1'b1;
        qcmd.delay = dev_irq_delay;
        qreq_cmd_q.push_back(qcmd);
        cmd.delay = dev_irq_delay;
        cmd.mask  = data[IrqLines-1:0];
        cmd.set   = 1'b1;
        irq_cmd_q.push_back(cmd);
      end
      RegBhold: bhold_until = cycle + data;
      RegWcount: dev_wcount++;
      RegDbgSeq: begin
        dbg_seq_q.push_back(data);
        dbg_requests++;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Beat data
  // ---------------------------------------------------------------------------------------
  function automatic logic [DataW-1:0] read_line(longint unsigned addr);
    longint unsigned off;
    if (wk_map_kind(addr) == AddrDev) begin
      off = (addr - TbDevBase) & ~64'hF;
      return {dev_read(off + 8), dev_read(off)};
    end
    if (wk_map_kind(addr) != AddrMem) return '0;
    if (mem.exists(addr >> 4)) return mem[addr>>4];
    return '0;
  endfunction

  function automatic void write_beat(longint unsigned addr, logic [DataW-1:0] data,
                                     logic [DataW/8-1:0] strb);
    logic [DataW-1:0] line;
    longint unsigned off;
    case (wk_map_kind(
        addr
    ))
      AddrMem: begin
        line = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
        for (int i = 0; i < LineBytes; i++) if (strb[i]) line[8*i+:8] = data[8*i+:8];
        mem[addr>>4] = line;
      end
      AddrDev: begin
        off = (addr - TbDevBase) & ~64'hF;
        if (strb[7:0] != 0) dev_write(off, data[63:0], strb[7:0]);
        if (strb[15:8] != 0) dev_write(off + 8, data[127:64], strb[15:8]);
      end
      default: ;
    endcase
  endfunction

  // Oldest-per-ID eligibility: an entry may respond when it is due and no older entry of the
  // same ID is still waiting.
  function automatic bit eligible_b(int i);
    if (b_q[i].due > cycle || cycle < bhold_until) return 0;
    if (errb_lag_on && b_q[i].resp != RespOkay && !drain_i) return 0;
    for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) return 0;
    return 1;
  endfunction

  // Response of a write burst: the write-only windows, else the address map.
  function automatic logic [1:0] wr_resp_of(longint unsigned addr);
    if (wr_slverr_on && addr >= wr_slverr_lo && addr <= wr_slverr_hi) return RespSlverr;
    if (wr_decerr_on && addr >= wr_decerr_lo && addr <= wr_decerr_hi) return RespDecerr;
    return resp_of(addr);
  endfunction

  // +axi_errb_lag: the oldest erroring write response, or -1.
  function automatic int errb_oldest();
    foreach (b_q[i]) if (b_q[i].resp != RespOkay) return i;
    return -1;
  endfunction

  // The anchored erroring response whose edge this is (selected now, handshaken N cycles after
  // its anchor), or -1.
  function automatic int errb_due();
    int i;
    i = errb_oldest();
    if (i < 0 || !errb_anchored || cycle < errb_at || b_q[i].due > cycle) return -1;
    for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) return -1;
    return i;
  endfunction

  // A write response handshaken at this edge: an erroring one advances the lag; a device
  // write's anchors the oldest waiting erroring response.
  function automatic void errb_handshake(int i);
    int e;
    if (b_q[i].resp != RespOkay) begin
      errb_anchored = 0;
      errb_seq = n_aw;
      errb_lag = (errb_lag == errb_lag_hi) ? errb_lag_lo : errb_lag + 1;
      n_errb_lagged++;
      return;
    end
    e = errb_oldest();
    if (e < 0 || errb_anchored || wk_map_kind(b_q[i].addr) != AddrDev) return;
    if (b_q[i].seq < b_q[e].seq || b_q[i].seq < errb_seq) return;
    errb_anchored = 1;
    errb_at = cycle + 64'(errb_lag) - 1;
  endfunction

  function automatic bit eligible_r(int i);
    if (ar_q[i].due > cycle) return 0;
    for (int j = 0; j < i; j++) if (ar_q[j].id == ar_q[i].id) return 0;
    return 1;
  endfunction

  function automatic int pick(int n_eligible_idx[$]);
    if (n_eligible_idx.size() == 0) return -1;
    return n_eligible_idx[rng.range(0, n_eligible_idx.size()-1)];
  endfunction

  function automatic longint unsigned latency();
    return 64'(rng.range(lat_min, lat_max));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Channel state machine: handshakes sampled at the clock edge, outputs registered
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    int cand[$];
    burst_t nb;
    longint unsigned a;
    if (!rst_ni) begin
      n_aw_dropped = n_aw - n_b;
      n_ar_dropped = n_ar - n_r_bursts;
      aw_q.delete();
      b_q.delete();
      ar_q.delete();
      b_sel = -1;
      r_sel = -1;
      errb_anchored = 0;
      dev_irq_delay = 0;
      dev_scratch = '0;
      dev_wcount = 0;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= RespOkay;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= RespOkay;
      s_axi_rlast <= 1'b0;
      idle_o <= 1'b1;
      balanced_o <= 1'b1;
      // A reset under traffic restores the image: the program restarts from it.
      if (n_aw + n_ar != traffic_at_load) begin
        load_image();
        traffic_at_load = n_aw + n_ar;
      end
    end else begin
      cycle++;
      // Write address
      if (s_axi_awvalid && s_axi_awready) begin
        nb.id = s_axi_awid;
        nb.addr = 64'(s_axi_awaddr);
        nb.len = int'(s_axi_awlen);
        nb.size = int'(s_axi_awsize);
        nb.burst = s_axi_awburst;
        nb.beat = 0;
        nb.due = 0;
        nb.resp = wr_resp_of(64'(s_axi_awaddr));
        nb.seq = n_aw;
        aw_q.push_back(nb);
        n_aw++;
      end
      // Write data: beats belong to the oldest write address with data outstanding.
      if (s_axi_wvalid && s_axi_wready) begin
        a = beat_addr(aw_q[0], aw_q[0].beat);
        if (aw_q[0].resp == RespOkay) write_beat(a, s_axi_wdata, s_axi_wstrb);
        n_w_beats++;
        aw_q[0].beat++;
        if (aw_q[0].beat > aw_q[0].len) begin
          nb = aw_q.pop_front();
          nb.due = cycle + latency();
          if (bid_hold && nb.id == bid_hold_id && nb.due < cycle + bid_hold_cycles) begin
            nb.due = cycle + bid_hold_cycles;
          end
          b_q.push_back(nb);
        end
      end
      // Write response
      if (s_axi_bvalid && s_axi_bready) begin
        if (b_sel != 0) n_reordered++;
        if (b_q[b_sel].resp != RespOkay) n_err_resp++;
        if (errb_lag_on) errb_handshake(b_sel);
        b_q.delete(b_sel);
        b_sel = -1;
        n_b++;
      end
      // Read address
      if (s_axi_arvalid && s_axi_arready) begin
        nb.id = s_axi_arid;
        nb.addr = 64'(s_axi_araddr);
        nb.len = int'(s_axi_arlen);
        nb.size = int'(s_axi_arsize);
        nb.burst = s_axi_arburst;
        nb.beat = 0;
        nb.due = cycle + latency();
        nb.resp = resp_of(64'(s_axi_araddr));
        nb.held = rhold && ar_touches(nb.addr, nb.len, nb.size, nb.burst, rhold_lo, rhold_hi);
        if (nb.held) begin
          if (nb.due < cycle + rhold_cycles) nb.due = cycle + rhold_cycles;
          n_rhold_acc++;
        end
        if (rid_hold && nb.id == rid_hold_id && nb.due < cycle + rid_hold_cycles) begin
          nb.due = cycle + rid_hold_cycles;
        end
        nb.seq = n_ar;
        if (ar_forbidden(nb.addr, nb.len, nb.size, nb.burst)) begin
          $fatal(1, "[axi mem] read burst at %h touches the forbidden range %h-%h", nb.addr,
                 ar_forbid_lo, ar_forbid_hi);
        end
        if (rderr_armed && (64'(s_axi_araddr) >> 6) == rderr_line) begin
          if (rderr_skip == 0) begin
            nb.resp = RespSlverr;
            rderr_armed = 1'b0;
          end else begin
            rderr_skip--;
          end
        end
        ar_q.push_back(nb);
        n_ar++;
      end
      // Read data
      if (s_axi_rvalid && s_axi_rready) begin
        n_r_beats++;
        ar_q[r_sel].beat++;
        if (ar_q[r_sel].beat > ar_q[r_sel].len) begin
          if (r_sel != 0) n_reordered++;
          if (ar_q[r_sel].resp != RespOkay) n_err_resp++;
          if (ar_q[r_sel].held) n_rhold_ans++;
          ar_q.delete(r_sel);
          n_r_bursts++;
        end
        r_sel = -1;
      end

      // Next outputs.
      s_axi_awready <= !drain_i && aw_q.size() < MaxOutstanding && rng.chance(ready_pct);
      s_axi_wready  <= aw_q.size() > 0 && rng.chance(ready_pct);
      s_axi_arready <= !drain_i && ar_q.size() < MaxOutstanding && rng.chance(ready_pct);

      if (!(s_axi_bvalid && !s_axi_bready)) begin
        s_axi_bvalid <= 1'b0;
        b_sel = -1;
        if (errb_lag_on && errb_due() >= 0) begin
          b_sel = errb_due();
        end else if (!rng.chance(gap_pct)) begin
          cand.delete();
          foreach (b_q[i]) if (eligible_b(i)) cand.push_back(i);
          b_sel = pick(cand);
        end
        if (b_sel >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_q[b_sel].id;
          s_axi_bresp <= b_q[b_sel].resp;
          if (fault == "bid" && !fault_done) begin
            s_axi_bid <= b_q[b_sel].id ^ IdW'(8);
            fault_done = 1;
          end
        end
      end

      if (!(s_axi_rvalid && !s_axi_rready)) begin
        s_axi_rvalid <= 1'b0;
        r_sel = -1;
        if (!rng.chance(gap_pct)) begin
          cand.delete();
          // A started burst continues unless read interleaving is enabled.
          foreach (ar_q[i]) if (ar_q[i].beat > 0) cand.push_back(i);
          if (cand.size() == 0 || interleave) begin
            foreach (ar_q[i]) if (ar_q[i].beat == 0 && eligible_r(i)) cand.push_back(i);
          end
          r_sel = pick(cand);
        end
        if (r_sel >= 0) begin
          a = beat_addr(ar_q[r_sel], ar_q[r_sel].beat);
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= ar_q[r_sel].id;
          s_axi_rresp <= ar_q[r_sel].resp;
          s_axi_rdata <= ar_q[r_sel].resp == RespOkay ? read_line(a) : '0;
          s_axi_rlast <= ar_q[r_sel].beat == ar_q[r_sel].len;
          if (fault == "rlast" && !fault_done && ar_q[r_sel].len > 0 &&
              ar_q[r_sel].beat == ar_q[r_sel].len) begin
            s_axi_rlast <= 1'b0;
            fault_done = 1;
          end
        end
      end else if (fault == "rstable" && !fault_done) begin
        s_axi_rdata <= ~s_axi_rdata;
        fault_done = 1;
      end
      idle_o <= aw_q.size() == 0 && b_q.size() == 0 && ar_q.size() == 0;
      balanced_o <= n_aw == n_b + n_aw_dropped && n_ar == n_r_bursts + n_ar_dropped;
    end
  end


  // Summary for the test log.
  function automatic void report();
    $display("[axi mem] AW %0d B %0d (W beats %0d), AR %0d R bursts %0d (beats %0d),", n_aw, n_b,
             n_w_beats, n_ar, n_r_bursts, n_r_beats);
    $display("[axi mem]   error responses %0d, out of order %0d, outstanding %0d/%0d/%0d",
             n_err_resp, n_reordered, aw_q.size(), b_q.size(), ar_q.size());
    if (errb_lag_on) $display("[axi mem]   erroring write responses lagged %0d", n_errb_lagged);
    if (n_aw_dropped + n_ar_dropped != 0) begin
      $display("[axi mem]   discarded by reset: AW %0d, AR %0d", n_aw_dropped, n_ar_dropped);
    end
  endfunction

endmodule
