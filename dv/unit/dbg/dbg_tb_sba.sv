// dbg_tb_sba: system-bus slave of the Debug Module unit test, standing in for the bus
// interface: accepts one request at a time with a random ready, answers after a random
// latency (response valid for one cycle, no ready), DECERR and SLVERR by address window
// (dbg_tb_pkg), memory elsewhere (bytes, untouched bytes from sba_init). Each request and
// response is an event of the reference model. Checks that the request stays stable while
// it waits and that the DM never has two accesses outstanding. rst_ni is the reset of the bus
// domain (the bus interface's, changed at core clock edges): while it is low the slave is not
// ready, and it drops the answer it owes (as the bus interface and the interconnect forget an
// access at their reset); ready and the answer's valid fall with it at once.
module dbg_tb_sba
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  import dbg_tb_pkg::*;
  import dbg_tb_model_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  wk_dev_req_t req_i,
    output logic        rsp_valid_o,
    output wk_sba_rsp_t rsp_o
);

  logic [7:0] mem[longint unsigned];
  longint unsigned rs = 64'h5BA5_5BA5_0000_0001;
  int unsigned ready_pct = 60;
  int unsigned lat_min = 0;
  int unsigned lat_max = 12;
  int unsigned reqs = 0;
  int unsigned errors = 0;
  int unsigned dropped = 0;  // answers dropped by a reset
  bit hold_ready = 0;  // keep ready low (a request waits for its grant)
  bit busy = 0;
  logic ready_q;
  logic rsp_valid_q;

  assign req_ready_o = ready_q && rst_ni;
  assign rsp_valid_o = rsp_valid_q && rst_ni;

  bit wait_valid = 0;
  wk_dev_req_t held;

  initial begin
    longint unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rs = rs ^ seed;
    ready_q = 0;
    rsp_valid_q = 0;
    rsp_o = '0;
  end

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    rs = rs ^ (rs << 13);
    rs = rs ^ (rs >> 7);
    rs = rs ^ (rs << 17);
    return lo + int'(rs % (64'(hi) - 64'(lo) + 1));
  endfunction

  function automatic logic [7:0] rd_byte(longint unsigned a);
    return mem.exists(a) ? mem[a] : sba_init(a);
  endfunction

  // A valid request holds its payload until accepted.
  always @(posedge clk_i) begin
    if (rst_ni && req_valid_i && !req_ready_o) begin
      if (wait_valid && req_i !== held) begin
        $error("[sba] request changed while waiting for ready");
        errors++;
      end
      wait_valid <= 1;
      held <= req_i;
    end else wait_valid <= 0;
  end

  initial begin
    forever begin
      @(posedge clk_i);
      ready_q <= 0;
      if (!busy && !hold_ready && rnd(1, 100) <= ready_pct) ready_q <= 1;
      if (req_valid_i && req_ready_o && rst_ni) begin
        wk_dev_req_t r;
        dbg_ev e;
        longint unsigned a;
        int unsigned n;
        logic [1:0] resp;
        longint unsigned rd;
        r = req_i;
        ready_q <= 0;
        busy = 1;
        reqs++;
        a = 64'(r.paddr);
        n = 1 << r.size;
        e = new();
        e.kind = EvSbaReq;
        e.we = r.we;
        e.paddr = a;
        e.size = n;
        e.data = r.wdata;
        push_ev(e);
        e.done = 1;
        fork
          begin
            dbg_ev er;
            int unsigned wait_n;
            bit lost;
            // rst_ni changes at clock edges: the value read at an edge is the one the DM
            // samples there
            wait_n = rnd(lat_min, lat_max);
            lost   = 0;
            while (wait_n > 0 && !lost) begin
              @(posedge clk_i);
              if (!rst_ni) lost = 1;
              wait_n--;
            end
            if (!lost) begin
              resp = sba_resp_of(a);
              rd   = 0;
              if (resp == AxiOkay && !r.we) begin
                for (int b = 0; b < n; b++) rd[8*b+:8] = rd_byte(a + b);
              end
              rsp_o.resp  <= resp;
              rsp_o.rdata <= r.we ? 64'h0 : rd;
              rsp_valid_q <= 1;
              @(posedge clk_i);
              // a write takes effect with its answer (none when the answer is dropped)
              if (rst_ni && resp == AxiOkay && r.we) begin
                for (int b = 0; b < n; b++) mem[a+b] = r.wdata[8*b+:8];
              end
              if (rst_ni) begin
                er = new();
                er.kind = EvSbaRsp;
                er.resp = resp;
                er.data = rd;
                push_ev(er);
                er.done = 1;
              end else lost = 1;
              rsp_valid_q <= 0;
            end
            if (lost) dropped++;
            busy = 0;
          end
        join_none
      end
    end
  end

endmodule
