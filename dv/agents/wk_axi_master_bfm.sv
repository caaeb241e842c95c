// wk_axi_master_bfm: AXI4 master stimulus of the AXI memory agent self-test (clk_i domain).
// Issues +bfm_n random transactions over IDs 0..7 (at most two outstanding per ID): line
// writes (INCR, full strobes), line reads (WRAP from any beat, or INCR), narrow reads and
// writes of 1 to 8 bytes to memory and to the device scratch register, and accesses to the
// error windows. It keeps its own reference image (the ELF lines plus every completed write)
// and checks every response: code by address range, read data beat by beat, order within an
// ID. Overlapping accesses wait for each other (AXI orders nothing across channels).
// +bfm_fault=wlast|wrap_len|unstable|cross4k|data plants a protocol or data fault, which the
// protocol checker or the data check must report. done_o rises when every transaction has
// completed; errors_o counts failed checks.
module wk_axi_master_bfm
  import wk_tb_pkg::*;
  import wk_cosim_pkg::*;
#(
    parameter int unsigned IdW   = 4,
    parameter int unsigned AddrW = 56,
    parameter int unsigned DataW = 128
) (
    // Clock and reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Status
    output logic                      done_o,
    output int unsigned               errors_o,
    // Write address channel
    output logic        [    IdW-1:0] m_axi_awid,
    output logic        [  AddrW-1:0] m_axi_awaddr,
    output logic        [        7:0] m_axi_awlen,
    output logic        [        2:0] m_axi_awsize,
    output logic        [        1:0] m_axi_awburst,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    // Write data channel
    output logic        [  DataW-1:0] m_axi_wdata,
    output logic        [DataW/8-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    // Write response channel
    input  logic        [    IdW-1:0] m_axi_bid,
    input  logic        [        1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    // Read address channel
    output logic        [    IdW-1:0] m_axi_arid,
    output logic        [  AddrW-1:0] m_axi_araddr,
    output logic        [        7:0] m_axi_arlen,
    output logic        [        2:0] m_axi_arsize,
    output logic        [        1:0] m_axi_arburst,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    // Read data channel
    input  logic        [    IdW-1:0] m_axi_rid,
    input  logic        [  DataW-1:0] m_axi_rdata,
    input  logic        [        1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready
);

  localparam int unsigned NumIds = 8;
  localparam int unsigned MaxPerId = 2;
  localparam longint unsigned MemBase = 64'h8000_0000;
  localparam longint unsigned SlverrBase = 64'hF000_0000;
  localparam longint unsigned DecerrBase = 64'hF001_0000;
  localparam longint unsigned DevDecerrBase = 64'h2000_0000;
  localparam longint unsigned UnmappedBase = 64'h4000_0000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef struct {
    int unsigned seq;
    bit write;
    logic [IdW-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    logic [1:0] resp;
    logic [DataW-1:0] data[$];
    logic [DataW/8-1:0] strb[$];
    int unsigned beat;
  } txn_t;

  wk_rng             rng;
  string             fault;
  int unsigned       n_txn;
  logic        [7:0] ref_mem             [longint unsigned];
  logic        [7:0] ref_dev             [8];
  txn_t              pend                [$];  // outstanding, issue order
  txn_t              aw_q                [$];
  txn_t              w_q                 [$];
  txn_t              ar_q                [$];
  int unsigned       seq = 0;
  int unsigned       completed = 0;
  int unsigned       reordered = 0;
  int unsigned       bp_aw = 0;
  int unsigned       bp_w = 0;
  int unsigned       bp_ar = 0;
  int unsigned       r_gaps = 0;
  bit                fault_done = 0;
  bit                data_fault_done = 0;

  function automatic logic [7:0] ref_byte(longint unsigned a);
    if (a >= TbDevBase + RegScratch && a < TbDevBase + RegScratch + 8)
      return ref_dev[a-TbDevBase-RegScratch];
    if (ref_mem.exists(a)) return ref_mem[a];
    return 8'h00;
  endfunction

  function automatic logic [1:0] expected_resp(longint unsigned a);
    if (a >= SlverrBase && a < SlverrBase + 64'h1_0000) return RespSlverr;
    if (a >= DecerrBase && a < DecerrBase + 64'h1_0000) return RespDecerr;
    if (a >= MemBase && a <= 64'hFFFF_FFFF) return RespOkay;
    if (a >= TbDevBase && a < TbDevBase + TbDevSize) return RespOkay;
    return RespDecerr;
  endfunction

  function automatic longint unsigned beat_addr(txn_t t, int unsigned n);
    longint unsigned nbytes;
    longint unsigned total;
    longint unsigned lo;
    longint unsigned a;
    nbytes = 64'd1 << t.size;
    if (n == 0) return t.addr;
    a = (t.addr & ~(nbytes - 1)) + 64'(n) * nbytes;
    if (t.burst == 2'b10) begin
      total = nbytes * 64'(t.len + 1);
      lo = t.addr & ~(total - 1);
      if (a >= lo + total) a = a - total;
    end
    return a;
  endfunction

  // Bytes touched by a transaction (a WRAP burst stays within its wrap window).
  function automatic longint unsigned span_lo(txn_t t);
    longint unsigned total;
    total = (64'd1 << t.size) * 64'(t.len + 1);
    return t.burst == 2'b10 ? (t.addr & ~(total - 1)) : (t.addr & ~((64'd1 << t.size) - 1));
  endfunction

  function automatic bit overlaps(txn_t t, bit write);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned plo;
    longint unsigned phi;
    lo = span_lo(t);
    hi = lo + (64'd1 << t.size) * 64'(t.len + 1);
    foreach (pend[i]) begin
      plo = span_lo(pend[i]);
      phi = plo + (64'd1 << pend[i].size) * 64'(pend[i].len + 1);
      if (lo < phi && plo < hi && (write || pend[i].write)) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned per_id(logic [IdW-1:0] id);
    int unsigned c = 0;
    foreach (pend[i]) if (pend[i].id == id) c++;
    return c;
  endfunction

  function automatic txn_t make_txn();
    txn_t t;
    int unsigned kind;
    int unsigned nbytes;
    longint unsigned lanes;
    t.seq = seq;
    t.id = IdW'(rng.range(0, NumIds - 1));
    t.beat = 0;
    kind = rng.range(0, 9);
    t.write = rng.chance(50);
    case (kind)
      0, 1, 2: begin  // line, WRAP reads start at any beat
        t.size  = 4;
        t.len   = 3;
        t.burst = t.write ? 2'b01 : (rng.chance(70) ? 2'b10 : 2'b01);
        t.addr  = MemBase + 64'(rng.range(0, 63)) * 64;
        if (t.burst == 2'b10) t.addr += 64'(rng.range(0, 3)) * 16;
      end
      3, 4: begin  // longer INCR just below a 4 KiB boundary
        t.size  = 4;
        t.len   = rng.range(0, 7);
        t.burst = 2'b01;
        t.addr  = MemBase + 64'h1000 - 64'(t.len + 1) * 16;
      end
      5, 6: begin  // narrow memory access
        t.size  = rng.range(0, 3);
        t.len   = 0;
        t.burst = 2'b01;
        t.addr  = MemBase + (64'(rng.range(0, 4095)) & ~((64'd1 << t.size) - 1));
      end
      7: begin  // device scratch
        t.size  = rng.range(0, 3);
        t.len   = 0;
        t.burst = 2'b01;
        t.addr  = TbDevBase + RegScratch + (64'(rng.range(0, 7)) & ~((64'd1 << t.size) - 1));
      end
      default: begin  // error windows and an unmapped address
        t.size  = rng.chance(50) ? 4 : 3;
        t.len   = t.size == 4 ? 3 : 0;
        t.burst = t.size == 4 ? 2'b10 : 2'b01;
        case (rng.range(
            0, 3
        ))
          0: t.addr = SlverrBase;
          1: t.addr = DecerrBase;
          2: t.addr = DevDecerrBase;
          default: t.addr = UnmappedBase;
        endcase
        t.addr += 64'(rng.range(0, 255)) * 64;
      end
    endcase
    t.resp = expected_resp(t.addr);
    nbytes = 1 << t.size;
    if (t.write) begin
      for (int b = 0; b <= int'(t.len); b++) begin
        logic [DataW-1:0] d;
        logic [DataW/8-1:0] s;
        longint unsigned a;
        a = beat_addr(t, b);
        for (int w = 0; w < DataW / 64; w++) d[64*w+:64] = rng.next();
        s = '0;
        for (int i = 0; i < nbytes; i++) begin
          if (nbytes == 16 || rng.chance(80)) s[int'(a&15)+i] = 1'b1;
        end
        t.data.push_back(d);
        t.strb.push_back(s);
      end
    end
    return t;
  endfunction

  // Reference update of a completed write.
  function automatic void commit_write(txn_t t);
    longint unsigned a;
    longint unsigned line;
    if (t.resp != RespOkay) return;
    for (int b = 0; b <= int'(t.len); b++) begin
      a = beat_addr(t, b);
      line = a & ~64'hF;
      for (int i = 0; i < DataW / 8; i++) begin
        if (t.strb[b][i]) begin
          if (line + i >= TbDevBase + RegScratch && line + i < TbDevBase + RegScratch + 8)
            ref_dev[line+i-TbDevBase-RegScratch] = t.data[b][8*i+:8];
          else ref_mem[line+i] = t.data[b][8*i+:8];
        end
      end
    end
  endfunction

  function automatic void error(string msg);
    $error("[axi bfm] %s", msg);
    errors_o++;
  endfunction

  // Oldest outstanding transaction of an ID and direction.
  function automatic int find_head(logic [IdW-1:0] id, bit write);
    foreach (pend[i]) if (pend[i].id == id && pend[i].write == write) return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Generator
  // ---------------------------------------------------------------------------------------
  initial begin
    longint unsigned s;
    longint unsigned a;
    longint unsigned lo;
    longint unsigned hi;
    int lines;
    string elf;
    string profile;
    txn_t t;
    int unsigned guard;
    done_o   = 1'b0;
    errors_o = 0;
    if (!$value$plusargs("seed=%d", s)) s = 1;
    if (!$value$plusargs("bfm_n=%d", n_txn)) n_txn = 400;
    if (!$value$plusargs("bfm_fault=%s", fault)) fault = "none";
    rng = new(s, 99);
    for (int i = 0; i < 8; i++) ref_dev[i] = 8'h00;
    if ($value$plusargs("elf=%s", elf)) begin
      lines = wk_elf_open(elf);
      for (int i = 0; i < lines; i++) begin
        wk_elf_line(i, a, lo, hi);
        for (int b = 0; b < 8; b++) begin
          ref_mem[a+64'(b)]   = lo[8*b+:8];
          ref_mem[a+64'(8+b)] = hi[8*b+:8];
        end
      end
    end
    wait (rst_ni);
    repeat (5) @(posedge clk_i);
    seq = 0;
    while (seq < n_txn) begin
      t = make_txn();
      guard = 0;
      while ((overlaps(
          t, t.write
      ) || per_id(
          t.id
      ) >= MaxPerId) && guard < 100000) begin
        @(posedge clk_i);
        guard++;
      end
      if (guard >= 100000) begin
        error("generator stalled: responses stopped");
        break;
      end
      pend.push_back(t);
      if (t.write) begin
        aw_q.push_back(t);
        w_q.push_back(t);
      end else begin
        ar_q.push_back(t);
      end
      seq++;
      repeat (rng.range(0, 2)) @(posedge clk_i);
    end
    guard = 0;
    while (pend.size() > 0 && guard < 200000) begin
      @(posedge clk_i);
      guard++;
    end
    if (pend.size() > 0) error($sformatf("%0d transactions never completed", pend.size()));
    // The fast profile answers at once: no backpressure, no gaps, little reordering.
    if (!$value$plusargs("axi_profile=%s", profile)) profile = "default";
    if (fault == "none" && profile != "fast") begin
      if (reordered == 0) error("no response ever overtook an older one of another ID");
      if (bp_aw == 0 || bp_w == 0 || bp_ar == 0) error("a request channel saw no backpressure");
      if (r_gaps == 0) error("read data never paused");
    end
    $display("[axi bfm] %0d transactions, %0d reordered, backpressure AW %0d W %0d AR %0d",
             completed, reordered, bp_aw, bp_w, bp_ar);
    done_o = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Channel drivers
  // ---------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    int h;
    longint unsigned a;
    txn_t t;
    if (!rst_ni) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_arvalid <= 1'b0;
      m_axi_bready <= 1'b0;
      m_axi_rready <= 1'b0;
      m_axi_awid <= '0;
      m_axi_awaddr <= '0;
      m_axi_awlen <= '0;
      m_axi_awsize <= '0;
      m_axi_awburst <= '0;
      m_axi_wdata <= '0;
      m_axi_wstrb <= '0;
      m_axi_wlast <= 1'b0;
      m_axi_arid <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen <= '0;
      m_axi_arsize <= '0;
      m_axi_arburst <= '0;
      fault_done = 0;
    end else begin
      if (m_axi_awvalid && !m_axi_awready) bp_aw++;
      if (m_axi_wvalid && !m_axi_wready) bp_w++;
      if (m_axi_arvalid && !m_axi_arready) bp_ar++;
      // Write address
      if (m_axi_awvalid && m_axi_awready) void'(aw_q.pop_front());
      if (!m_axi_awvalid || m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
        if (aw_q.size() > 0 && !(m_axi_awvalid && aw_q.size() == 0) && rng.chance(70)) begin
          t = aw_q[0];
          m_axi_awvalid <= 1'b1;
          m_axi_awid <= t.id;
          m_axi_awaddr <= AddrW'(t.addr);
          m_axi_awlen <= 8'(t.len);
          m_axi_awsize <= 3'(t.size);
          m_axi_awburst <= t.burst;
          if (fault == "wrap_len" && !fault_done && t.len == 3) begin
            m_axi_awburst <= 2'b10;
            m_axi_awlen   <= 8'd2;
            fault_done = 1;
          end
        end
      end else if (fault == "unstable" && !fault_done) begin
        m_axi_awaddr <= m_axi_awaddr ^ 16;
        fault_done = 1;
      end
      // Write data
      if (m_axi_wvalid && m_axi_wready) begin
        w_q[0].beat++;
        if (w_q[0].beat > w_q[0].len) void'(w_q.pop_front());
      end
      if (!m_axi_wvalid || m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
        if (w_q.size() > 0 && rng.chance(70)) begin
          m_axi_wvalid <= 1'b1;
          m_axi_wdata  <= w_q[0].data[w_q[0].beat];
          m_axi_wstrb  <= w_q[0].strb[w_q[0].beat];
          m_axi_wlast  <= w_q[0].beat == w_q[0].len;
          if (fault == "wlast" && !fault_done && w_q[0].len == 3 && w_q[0].beat == 2) begin
            m_axi_wlast <= 1'b1;
            fault_done = 1;
          end
        end
      end
      // Read address
      if (m_axi_arvalid && m_axi_arready) void'(ar_q.pop_front());
      if (!m_axi_arvalid || m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
        if (ar_q.size() > 0 && rng.chance(70)) begin
          t = ar_q[0];
          m_axi_arvalid <= 1'b1;
          m_axi_arid <= t.id;
          m_axi_araddr <= AddrW'(t.addr);
          m_axi_arlen <= 8'(t.len);
          m_axi_arsize <= 3'(t.size);
          m_axi_arburst <= t.burst;
          if (fault == "cross4k" && !fault_done && t.len == 3 && t.burst == 2'b01) begin
            m_axi_araddr <= AddrW'(MemBase + 64'hFF0);
            fault_done = 1;
          end
        end
      end
      // Write response
      if (m_axi_bvalid && m_axi_bready) begin
        h = find_head(m_axi_bid, 1);
        if (h < 0) begin
          error($sformatf("B for ID %0d with no write outstanding", m_axi_bid));
        end else begin
          if (m_axi_bresp != pend[h].resp)
            error($sformatf(
                  "B resp %0d for %h, expected %0d", m_axi_bresp, pend[h].addr, pend[h].resp));
          if (h != 0) reordered++;
          commit_write(pend[h]);
          pend.delete(h);
          completed++;
        end
      end
      // Read data
      if (m_axi_rvalid && m_axi_rready) begin
        h = find_head(m_axi_rid, 0);
        if (h < 0) begin
          error($sformatf("R for ID %0d with no read outstanding", m_axi_rid));
        end else begin
          check_beat(h);
          pend[h].beat++;
          if (m_axi_rlast != (pend[h].beat > pend[h].len))
            error($sformatf(
                  "RLAST %0d on beat %0d of len %0d", m_axi_rlast, pend[h].beat - 1, pend[h].len));
          if (m_axi_rlast || pend[h].beat > pend[h].len) begin
            if (h != 0) reordered++;
            pend.delete(h);
            completed++;
          end
        end
      end else if (!m_axi_rvalid && pend.size() > 0) begin
        r_gaps++;
      end
      m_axi_bready <= rng.chance(70);
      m_axi_rready <= rng.chance(70);
    end
  end

  // Compares the valid byte lanes of the current read beat with the reference image.
  function automatic void check_beat(int h);
    longint unsigned a;
    longint unsigned nbytes;
    int unsigned lo;
    int unsigned hi;
    logic [7:0] want;
    if (m_axi_rresp != pend[h].resp) begin
      error($sformatf("R resp %0d for %h, expected %0d", m_axi_rresp, pend[h].addr, pend[h].resp));
      return;
    end
    if (pend[h].resp != RespOkay) return;
    a = beat_addr(pend[h], pend[h].beat);
    nbytes = 64'd1 << pend[h].size;
    lo = int'(a & 15);
    hi = int'(((a & ~(nbytes - 1)) + nbytes - 1) & 15);
    for (int i = lo; i <= int'(hi); i++) begin
      want = ref_byte((a & ~64'hF) + 64'(i));
      if (fault == "data" && !data_fault_done) begin
        want = ~want;
        data_fault_done = 1;
      end
      if (m_axi_rdata[8*i+:8] != want) begin
        error($sformatf(
              "read %h beat %0d byte %0d: got %h, expected %h",
              pend[h].addr,
              pend[h].beat,
              i,
              m_axi_rdata[8*i+:8],
              want
              ));
        return;
      end
    end
  endfunction

endmodule
