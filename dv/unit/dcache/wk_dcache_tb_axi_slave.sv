// wk_dcache_tb_axi_slave: AXI4 slave memory of the D-cache unit test, on the AXI clock. Memory,
// error ranges and timing come from the testbench package (axi_mem, errmap, profile). Every
// request waits a random latency; AWREADY, WREADY and ARREADY are random; BVALID and RVALID
// come with random gaps; responses of different IDs leave in any order, those of one ID in
// request order; read bursts of different IDs interleave in some phases; write data may be
// taken before its address in some phases. RRESP is given per beat from the error map (a line
// may fail on some beats only); BRESP from the burst address. Checks: each AR, AW and W against
// the requester's expectation (axi_check); a line fill of the D-cache never reads a line whose
// write is still outstanding at the slave (address accepted, response not yet sent). The
// handshake rules themselves are checked by wk_axi4_sva, bound to this module. Plusargs:
// +seed=N, +axi_trace (one line per handshake).
module wk_dcache_tb_axi_slave
  import wk_pkg::*;
  import wk_dcache_tb_pkg::*;
#(
    parameter int unsigned IdW   = 4,
    parameter int unsigned AddrW = 56,
    parameter int unsigned DataW = 128
) (
    // Clock and reset (AXI domain)
    input  logic               clk_i,
    input  logic               rst_ni,
    // Status to the test
    output logic               idle_o,
    // Write address channel
    input  logic [    IdW-1:0] s_axi_awid,
    input  logic [  AddrW-1:0] s_axi_awaddr,
    input  logic [        7:0] s_axi_awlen,
    input  logic [        2:0] s_axi_awsize,
    input  logic [        1:0] s_axi_awburst,
    input  logic               s_axi_awlock,
    input  logic [        3:0] s_axi_awcache,
    input  logic [        2:0] s_axi_awprot,
    input  logic [        3:0] s_axi_awqos,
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
    input  logic               s_axi_arlock,
    input  logic [        3:0] s_axi_arcache,
    input  logic [        2:0] s_axi_arprot,
    input  logic [        3:0] s_axi_arqos,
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

  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned MaxEarlyBeats = 8;

  if (DataW != 128) begin : g_check_width
    $error("wk_dcache_tb_axi_slave models a 128-bit data bus");
  end

  typedef struct {
    logic [IdW-1:0]  id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    logic [1:0]      burst;
    longint unsigned due;
    int unsigned     beat;
    tb_axi_expect_t  exp;
  } burst_t;

  typedef struct {
    logic [DataW-1:0]   data;
    logic [DataW/8-1:0] strb;
    logic               last;
  } wbeat_t;

  wk_rng rng;
  longint unsigned cycle = 0;
  burst_t aw_q[$];  // write addresses waiting for their data, oldest first
  wbeat_t w_q[$];  // write beats not yet matched to an address
  burst_t b_q[$];  // writes waiting for their response
  burst_t ar_q[$];  // reads
  int b_sel;
  int r_sel;

  bit trace;

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("axi_trace");
    rng   = new(seed, 5);
  end

  // +axi_trace: one line per handshake, for debugging.
  always @(posedge clk_i) begin
    if (trace && rst_ni) begin
      if (s_axi_awvalid && s_axi_awready) begin
        $display("[axi] %0t AW id %0d addr %h len %0d", $realtime, s_axi_awid, s_axi_awaddr,
                 s_axi_awlen);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        $display("[axi] %0t W strb %h last %0d", $realtime, s_axi_wstrb, s_axi_wlast);
      end
      if (s_axi_bvalid && s_axi_bready) begin
        $display("[axi] %0t B id %0d resp %0d", $realtime, s_axi_bid, s_axi_bresp);
      end
      if (s_axi_arvalid && s_axi_arready) begin
        $display("[axi] %0t AR id %0d addr %h len %0d", $realtime, s_axi_arid, s_axi_araddr,
                 s_axi_arlen);
      end
      if (s_axi_rvalid && s_axi_rready) begin
        $display("[axi] %0t R id %0d resp %0d last %0d", $realtime, s_axi_rid, s_axi_rresp,
                 s_axi_rlast);
      end
    end
  end

  // AMBA AXI protocol specification, burst addressing.
  function automatic longint unsigned beat_addr(burst_t b, int unsigned n);
    longint unsigned nbytes = 64'd1 << b.size;
    longint unsigned total;
    longint unsigned lo;
    longint unsigned a;
    if (b.burst == AXI_BURST_FIXED || n == 0) return b.addr;
    a = (b.addr & ~(nbytes - 1)) + 64'(n) * nbytes;
    if (b.burst == AXI_BURST_WRAP) begin
      total = nbytes * 64'(b.len + 1);
      lo = b.addr & ~(total - 1);
      if (a >= lo + total) a = a - total;
    end
    return a;
  endfunction

  function automatic longint unsigned latency();
    return 64'(rng.range(profile.lat_min, profile.lat_max));
  endfunction

  // Responses of one ID leave in request order: a candidate must be the oldest of its ID.
  function automatic bit first_of_id(burst_t q[$], int i);
    for (int j = 0; j < i; j++) if (q[j].id == q[i].id) return 0;
    return 1;
  endfunction

  // A write to the line is outstanding: address accepted, response not yet sent.
  function automatic bit write_outstanding(longint unsigned line);
    foreach (aw_q[i]) if (line_of(aw_q[i].addr) == line) return 1;
    foreach (b_q[i]) if (line_of(b_q[i].addr) == line) return 1;
    return 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    burst_t nb;
    wbeat_t wb;
    int cand[$];
    longint unsigned a;
    tb_resp_e resp;
    logic awready_next;
    logic wready_next;
    if (!rst_ni) begin
      // Transactions outstanding at a reset are lost (the core is reset with the AXI side).
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      ar_q.delete();
      b_sel = -1;
      r_sel = -1;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
      idle_o <= 1'b1;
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
        nb.exp = axi_check.aw(
          int'(s_axi_awid),
          nb.addr,
          nb.len,
          nb.size,
          s_axi_awburst,
          s_axi_awlock,
          s_axi_awcache,
          s_axi_awprot,
          s_axi_awqos
        );
        aw_q.push_back(nb);
      end
      // Write data, matched to the addresses in order (it may come first).
      if (s_axi_wvalid && s_axi_wready) begin
        wb.data = s_axi_wdata;
        wb.strb = s_axi_wstrb;
        wb.last = s_axi_wlast;
        if (aw_q.size() == 0) axi_check.w_before_aw++;
        w_q.push_back(wb);
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        wb = w_q.pop_front();
        a  = beat_addr(aw_q[0], aw_q[0].beat);
        // The memory takes the data even when the response is an error.
        axi_mem.write_beat(a, wb.data, wb.strb);
        axi_check.w(int'(aw_q[0].id), aw_q[0].exp, aw_q[0].beat, wb.data, wb.strb);
        aw_q[0].beat++;
        if (aw_q[0].beat > aw_q[0].len) begin
          nb = aw_q.pop_front();
          nb.due = cycle + latency();
          b_q.push_back(nb);
        end
      end
      // Write response
      if (s_axi_bvalid && s_axi_bready) begin
        if (b_sel != 0) axi_check.reordered++;
        axi_check.b_sent(int'(b_q[b_sel].id), s_axi_bresp, b_q[b_sel].addr);
        b_q.delete(b_sel);
        b_sel = -1;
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
        axi_check.ar(int'(s_axi_arid), nb.addr, nb.len, nb.size, s_axi_arburst, s_axi_arlock,
                     s_axi_arcache, s_axi_arprot, s_axi_arqos);
        foreach (ar_q[i]) begin
          if (ar_q[i].id == s_axi_arid) begin
            axi_check.fail($sformatf("AR ID %0d reused while outstanding", s_axi_arid));
          end
        end
        if (int'(s_axi_arid) < MSHRS && write_outstanding(line_of(nb.addr))) begin
          axi_check.fail($sformatf(
                         "line fill of %h while a write of the line is outstanding", nb.addr));
        end
        ar_q.push_back(nb);
      end
      // Read data
      if (s_axi_rvalid && s_axi_rready) begin
        axi_check.r_beats++;
        if (s_axi_rresp != 0) axi_check.r_err_beats++;
        ar_q[r_sel].beat++;
        if (ar_q[r_sel].beat > ar_q[r_sel].len) begin
          if (r_sel != 0) axi_check.reordered++;
          ar_q.delete(r_sel);
        end
        r_sel = -1;
      end

      // Next outputs
      // With data taken ahead of its address, AWREADY and WREADY are not raised together: the
      // protocol checker would take an address accepted with a beat as that beat's burst.
      awready_next = aw_q.size() + b_q.size() < MaxOutstanding && rng.chance(profile.ready_pct);
      wready_next = (aw_q.size() > 0 || (profile.w_before_aw && w_q.size() < MaxEarlyBeats)) &&
          rng.chance(profile.ready_pct);
      if (w_q.size() > 0 && awready_next) wready_next = 1'b0;
      s_axi_awready <= awready_next;
      s_axi_wready  <= wready_next;
      s_axi_arready <= ar_q.size() < MaxOutstanding && rng.chance(profile.ready_pct);

      if (!(s_axi_bvalid && !s_axi_bready)) begin
        s_axi_bvalid <= 1'b0;
        b_sel = -1;
        if (!rng.chance(profile.gap_pct)) begin
          cand.delete();
          foreach (b_q[i]) if (b_q[i].due <= cycle && first_of_id(b_q, i)) cand.push_back(i);
          if (cand.size() > 0) b_sel = cand[rng.range(0, cand.size()-1)];
        end
        if (b_sel >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_q[b_sel].id;
          s_axi_bresp <= 2'(errmap.write_resp(b_q[b_sel].addr));
        end
      end

      if (!(s_axi_rvalid && !s_axi_rready)) begin
        s_axi_rvalid <= 1'b0;
        r_sel = -1;
        if (!rng.chance(profile.gap_pct)) begin
          cand.delete();
          // A started burst goes on unless bursts interleave in this phase.
          foreach (ar_q[i]) if (ar_q[i].beat > 0) cand.push_back(i);
          if (cand.size() > 0 && profile.interleave) axi_check.interleaved++;
          if (cand.size() == 0 || profile.interleave) begin
            foreach (ar_q[i]) begin
              if (ar_q[i].beat == 0 && ar_q[i].due <= cycle && first_of_id(ar_q, i)) begin
                cand.push_back(i);
              end
            end
          end
          if (cand.size() > 0) r_sel = cand[rng.range(0, cand.size()-1)];
        end
        if (r_sel >= 0) begin
          a = beat_addr(ar_q[r_sel], ar_q[r_sel].beat);
          resp = errmap.read_resp(a);
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= ar_q[r_sel].id;
          s_axi_rresp <= 2'(resp);
          s_axi_rdata <= resp == RESP_OKAY ? axi_mem.read_beat(a) : {rng.next(), rng.next()};
          s_axi_rlast <= ar_q[r_sel].beat == ar_q[r_sel].len;
        end
      end
      idle_o <= aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && ar_q.size() == 0;
    end
  end

endmodule
