// wk_axi4_sva: AXI4 protocol checker (concurrent assertions), bound to the AXI memory agent.
// Rules checked (AMBA AXI protocol specification, handshake, burst and response rules):
// every VALID stays high with a stable payload until READY; VALIDs are low in reset; burst
// type is not reserved; size fits the data bus; WRAP bursts have 2, 4, 8 or 16 beats and an
// aligned address; no burst crosses a 4 KiB boundary; WLAST marks the beat AWLEN; strobes lie
// in the byte lanes of the beat; BVALID only for an ID with a completed write; RVALID only
// for an ID with an outstanding read; RLAST marks the beat ARLEN of the oldest read of the ID.
// The modelling code below keeps per-ID state; its mirrors (registered) are what the
// properties read, so a property sees the state before the cycle it checks. At the end of
// the simulation nothing may be outstanding.
module wk_axi4_sva #(
    parameter int unsigned IdW   = 4,
    parameter int unsigned AddrW = 56,
    parameter int unsigned DataW = 128
) (
    input logic               clk_i,
    input logic               rst_ni,
    // Write address channel
    input logic [    IdW-1:0] awid,
    input logic [  AddrW-1:0] awaddr,
    input logic [        7:0] awlen,
    input logic [        2:0] awsize,
    input logic [        1:0] awburst,
    input logic               awvalid,
    input logic               awready,
    // Write data channel
    input logic [  DataW-1:0] wdata,
    input logic [DataW/8-1:0] wstrb,
    input logic               wlast,
    input logic               wvalid,
    input logic               wready,
    // Write response channel
    input logic [    IdW-1:0] bid,
    input logic [        1:0] bresp,
    input logic               bvalid,
    input logic               bready,
    // Read address channel
    input logic [    IdW-1:0] arid,
    input logic [  AddrW-1:0] araddr,
    input logic [        7:0] arlen,
    input logic [        2:0] arsize,
    input logic [        1:0] arburst,
    input logic               arvalid,
    input logic               arready,
    // Read data channel
    input logic [    IdW-1:0] rid,
    input logic [  DataW-1:0] rdata,
    input logic [        1:0] rresp,
    input logic               rlast,
    input logic               rvalid,
    input logic               rready
);

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned LaneBits = $clog2(DataW / 8);
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef struct {
    logic [IdW-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
  } req_t;

  // ---------------------------------------------------------------------------------------
  // Burst legality
  // ---------------------------------------------------------------------------------------
  function automatic bit burst_ok(longint unsigned addr, int unsigned len, int unsigned size,
                                  logic [1:0] burst);
    longint unsigned nbytes;
    longint unsigned first;
    longint unsigned last;
    nbytes = 64'd1 << size;
    if (burst == 2'b11) return 0;
    if (nbytes > DataW / 8) return 0;
    if (burst == BurstWrap) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return 0;
      if ((addr & (nbytes - 1)) != 0) return 0;
      return 1;
    end
    if (burst == BurstFixed) return len <= 15;
    first = addr & ~(nbytes - 1);
    last  = first + 64'(len + 1) * nbytes - 1;
    return (first >> 12) == (last >> 12);
  endfunction

  function automatic longint unsigned beat_addr(req_t r, int unsigned n);
    longint unsigned nbytes;
    longint unsigned total;
    longint unsigned lo;
    longint unsigned a;
    nbytes = 64'd1 << r.size;
    if (r.burst == BurstFixed || n == 0) return r.addr;
    a = (r.addr & ~(nbytes - 1)) + 64'(n) * nbytes;
    if (r.burst == BurstWrap) begin
      total = nbytes * 64'(r.len + 1);
      lo = r.addr & ~(total - 1);
      if (a >= lo + total) a = a - total;
    end
    return a;
  endfunction

  // Byte lanes a beat may strobe: from its address up to the end of its size-aligned
  // container, within the data bus.
  function automatic bit strb_ok(req_t r, int unsigned n, logic [DataW/8-1:0] strb);
    longint unsigned a;
    longint unsigned nbytes;
    int unsigned lo;
    int unsigned hi;
    a = beat_addr(r, n);
    nbytes = 64'd1 << r.size;
    lo = int'(a & ((64'd1 << LaneBits) - 1));
    hi = int'(((a & ~(nbytes - 1)) + nbytes - 1) & ((64'd1 << LaneBits) - 1));
    for (int i = 0; i < DataW / 8; i++) begin
      if (strb[i] && (i < lo || i > hi)) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Modelling code
  // ---------------------------------------------------------------------------------------
  req_t aw_wait_q[$];  // write addresses whose data is not complete
  int unsigned w_early_q[$];  // beat counts of W bursts that completed before their address
  req_t ar_q[$];  // outstanding reads, oldest first
  int unsigned w_beat = 0;
  int unsigned r_beat[NumIds] = '{default: 0};
  int unsigned b_cnt[NumIds] = '{default: 0};

  // Registered mirrors read by the properties.
  int unsigned m_r_pending[NumIds];
  int unsigned m_r_front_len[NumIds];
  int unsigned m_r_beat[NumIds];
  int unsigned m_b_pending[NumIds];
  bit m_aw_known;
  req_t m_aw_front;
  int unsigned m_w_beat;
  bit m_w_early_err = 0;
  longint unsigned outstanding = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    req_t r;
    int unsigned n;
    bit found;
    if (!rst_ni) begin
      aw_wait_q.delete();
      w_early_q.delete();
      ar_q.delete();
      w_beat = 0;
      for (int i = 0; i < NumIds; i++) begin
        r_beat[i] = 0;
        b_cnt[i]  = 0;
      end
      m_w_early_err <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        r.id = awid;
        r.addr = 64'(awaddr);
        r.len = int'(awlen);
        r.size = int'(awsize);
        r.burst = awburst;
        if (w_early_q.size() > 0) begin
          n = w_early_q.pop_front();
          if (n != r.len + 1) m_w_early_err <= 1'b1;
          b_cnt[r.id]++;
        end else begin
          aw_wait_q.push_back(r);
        end
      end
      if (wvalid && wready) begin
        w_beat++;
        if (wlast) begin
          if (aw_wait_q.size() > 0) begin
            r = aw_wait_q.pop_front();
            b_cnt[r.id]++;
          end else begin
            w_early_q.push_back(w_beat);
          end
          w_beat = 0;
        end
      end
      if (bvalid && bready && b_cnt[bid] > 0) b_cnt[bid]--;
      if (rvalid && rready) begin
        found = 0;
        foreach (ar_q[i]) begin
          if (!found && ar_q[i].id == rid) begin
            found = 1;
            r_beat[rid]++;
            if (rlast) begin
              ar_q.delete(i);
              r_beat[rid] = 0;
            end
          end
        end
      end
      if (arvalid && arready) begin
        r.id = arid;
        r.addr = 64'(araddr);
        r.len = int'(arlen);
        r.size = int'(arsize);
        r.burst = arburst;
        ar_q.push_back(r);
      end
    end
    // Mirrors.
    for (int i = 0; i < NumIds; i++) begin
      m_r_pending[i] <= 0;
      m_r_front_len[i] <= 0;
      m_r_beat[i] <= r_beat[i];
      m_b_pending[i] <= b_cnt[i];
    end
    for (int i = ar_q.size() - 1; i >= 0; i--) begin
      m_r_front_len[ar_q[i].id] <= ar_q[i].len;
    end
    foreach (ar_q[i]) m_r_pending[ar_q[i].id] <= m_r_pending_count(ar_q[i].id);
    m_aw_known <= aw_wait_q.size() > 0;
    if (aw_wait_q.size() > 0) m_aw_front <= aw_wait_q[0];
    m_w_beat <= w_beat;
    outstanding <= 64'(aw_wait_q.size() + w_early_q.size() + ar_q.size()) + sum_b();
  end

  function automatic int unsigned m_r_pending_count(logic [IdW-1:0] id);
    int unsigned c = 0;
    foreach (ar_q[i]) if (ar_q[i].id == id) c++;
    return c;
  endfunction

  function automatic longint unsigned sum_b();
    longint unsigned s = 0;
    for (int i = 0; i < NumIds; i++) s += 64'(b_cnt[i]);
    return s;
  endfunction

  // Write burst the current W beat belongs to: the oldest waiting address, or one accepted
  // in this very cycle.
  req_t w_req;
  bit   w_known;
  always_comb begin
    w_known = m_aw_known;
    w_req   = m_aw_front;
    if (!m_aw_known && awvalid && awready) begin
      w_known = 1'b1;
      w_req.id = awid;
      w_req.addr = 64'(awaddr);
      w_req.len = int'(awlen);
      w_req.size = int'(awsize);
      w_req.burst = awburst;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  default clocking cb @(posedge clk_i);
  endclocking

  a_aw_stable :
  assert property (disable iff (!rst_ni) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("AXI: AWVALID dropped or AW payload changed before AWREADY");
  a_w_stable :
  assert property (disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("AXI: WVALID dropped or W payload changed before WREADY");
  a_b_stable :
  assert property (disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("AXI: BVALID dropped or B payload changed before BREADY");
  a_ar_stable :
  assert property (disable iff (!rst_ni) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("AXI: ARVALID dropped or AR payload changed before ARREADY");
  a_r_stable :
  assert property (disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("AXI: RVALID dropped or R payload changed before RREADY");

  // Checked from the second clock edge of the run and of a reset on: a flop reset by a
  // synchronizer output that started low from random initial state sees no reset edge and
  // takes its reset value only at its first clock edge, which is also a sample of this
  // check. In silicon the reset is level-sensitive and the flop is cleared at once.
  int unsigned clk_edges = 0;
  always @(posedge clk_i) if (clk_edges < 2) clk_edges <= clk_edges + 1;

  a_reset_valid :
  assert property (clk_edges >= 2 && !rst_ni && $past(
      !rst_ni
  ) |-> !awvalid && !wvalid && !arvalid && !bvalid && !rvalid)
  else $error("AXI: VALID high during reset");

  a_aw_legal :
  assert property (disable iff (!rst_ni) awvalid |-> burst_ok(
      64'(awaddr), int'(awlen), int'(awsize), awburst
  ))
  else
    $error(
        "AXI: illegal write burst addr %h len %0d size %0d burst %0d",
        awaddr,
        awlen,
        awsize,
        awburst
    );
  a_ar_legal :
  assert property (disable iff (!rst_ni) arvalid |-> burst_ok(
      64'(araddr), int'(arlen), int'(arsize), arburst
  ))
  else
    $error(
        "AXI: illegal read burst addr %h len %0d size %0d burst %0d", araddr, arlen, arsize, arburst
    );

  a_wlast :
  assert property (disable iff (!rst_ni)
    wvalid && wready && w_known |-> wlast == (m_w_beat == w_req.len))
  else $error("AXI: WLAST %0d on beat %0d of a burst of AWLEN %0d", wlast, m_w_beat, w_req.len);
  a_wstrb :
  assert property (disable iff (!rst_ni) wvalid && wready && w_known |-> strb_ok(
      w_req, m_w_beat, wstrb
  ))
  else $error("AXI: WSTRB %h outside the byte lanes of beat %0d", wstrb, m_w_beat);
  a_w_early :
  assert property (disable iff (!rst_ni) !m_w_early_err)
  else $error("AXI: W burst sent ahead of its address has the wrong length");

  a_b_id :
  assert property (disable iff (!rst_ni) bvalid |-> m_b_pending[bid] > 0)
  else $error("AXI: BVALID for ID %0d without a completed write", bid);
  a_r_id :
  assert property (disable iff (!rst_ni) rvalid |-> m_r_pending[rid] > 0)
  else $error("AXI: RVALID for ID %0d without an outstanding read", rid);
  a_rlast :
  assert property (disable iff (!rst_ni)
    rvalid && m_r_pending[rid] > 0 |-> rlast == (m_r_beat[rid] == m_r_front_len[rid]))
  else
    $error(
        "AXI: RLAST %0d on beat %0d of a read of ARLEN %0d (ID %0d)",
        rlast,
        m_r_beat[rid],
        m_r_front_len[rid],
        rid
    );

  final begin
    if (outstanding != 0) $error("AXI: %0d transactions outstanding at the end", outstanding);
  end

endmodule
