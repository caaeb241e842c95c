// lsu_tb_mem: behavioural memory of the LSU unit test, at the bus-interface messages of the
// D-cache and the device port. Line reads: random ready, random latency, WRAP beats critical
// first, at most one beat every two cycles, MSHRs answered out of order; error lines return
// err, and an armed line fails at its next read only (the drain refill error). Write-backs:
// random ready, the line written into the physical memory when accepted, response after a
// random delay. Device accesses: one at a time, random ready and latency, err in the device
// error range. Every protocol rule it relies on is checked here.
module lsu_tb_mem
  import wk_pkg::*;
  import lsu_tb_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // Line reads
    input  logic             dc_biu_rd_valid_i,
    output logic             dc_biu_rd_ready_o,
    input  wk_line_rd_req_t  dc_biu_rd_req_i,
    output logic             biu_dc_rd_valid_o,
    output wk_line_rd_beat_t biu_dc_rd_beat_o,
    // Write-backs
    input  logic             dc_biu_wr_valid_i,
    output logic             dc_biu_wr_ready_o,
    input  wk_line_wr_req_t  dc_biu_wr_req_i,
    output logic             biu_dc_wr_valid_o,
    output wk_line_wr_rsp_t  biu_dc_wr_rsp_o,
    // Device accesses
    input  logic             dc_biu_dev_valid_i,
    output logic             dc_biu_dev_ready_o,
    input  wk_dev_req_t      dc_biu_dev_req_i,
    output logic             biu_dc_dev_valid_o,
    output wk_dev_rsp_t      biu_dc_dev_rsp_o,
    // Statistics
    output int unsigned      n_reads_o,
    output int unsigned      n_writebacks_o,
    output int unsigned      n_dev_o
);

  typedef struct {
    int unsigned     mshr;
    longint unsigned paddr;
    longint unsigned ready_at;
    int unsigned     sent;      // beats sent
    bit              err_once;  // the read of the armed line: every beat errs
  } rd_t;

  typedef struct {
    int unsigned     wbb;
    longint unsigned ready_at;
  } wr_t;

  rd_t                   rd_q                                     [$];
  wr_t                   wr_q                                     [$];
  bit              [3:0] rd_busy;  // read outstanding per MSHR ID
  bit              [1:0] wr_busy;
  longint unsigned       cycle;
  longint unsigned       last_beat;
  bit                    dev_busy;
  longint unsigned       dev_ready_at;
  wk_dev_req_t           dev_req;
  wk_line_rd_req_t       rd_hold;
  bit                    rd_holding;
  wk_line_wr_req_t       wr_hold;
  bit                    wr_holding;
  wk_dev_req_t           dev_hold;
  bit                    dev_holding;

  function automatic logic [127:0] beat_data(longint unsigned line, int unsigned beat);
    logic [127:0] d;
    for (int unsigned b = 0; b < 16; b++) d[8*b+:8] = phys_rd(line + 16 * beat + b);
    return d;
  endfunction

  initial begin
    n_reads_o = 0;
    n_writebacks_o = 0;
    n_dev_o = 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q.delete();
      wr_q.delete();
      rd_busy = '0;
      wr_busy = '0;
      cycle = 0;
      last_beat = 0;
      dev_busy = 0;
      rd_holding = 0;
      wr_holding = 0;
      dev_holding = 0;
      dc_biu_rd_ready_o  <= 1'b0;
      dc_biu_wr_ready_o  <= 1'b0;
      dc_biu_dev_ready_o <= 1'b0;
      biu_dc_rd_valid_o  <= 1'b0;
      biu_dc_wr_valid_o  <= 1'b0;
      biu_dc_dev_valid_o <= 1'b0;
    end else begin
      cycle++;
      // ---- Requests taken at this edge, with the valid/ready rules
      if (rd_holding && (!dc_biu_rd_valid_i || dc_biu_rd_req_i != rd_hold)) begin
        $error("lsu_tb_mem: line read request dropped or changed before accepted");
      end
      rd_holding = dc_biu_rd_valid_i && !dc_biu_rd_ready_o;
      rd_hold = dc_biu_rd_req_i;
      if (dc_biu_rd_valid_i && dc_biu_rd_ready_o) begin
        rd_t r;
        if (rd_busy[dc_biu_rd_req_i.mshr]) $error("lsu_tb_mem: read ID reused while busy");
        rd_busy[dc_biu_rd_req_i.mshr] = 1'b1;
        r.mshr = dc_biu_rd_req_i.mshr;
        r.paddr = longint'(dc_biu_rd_req_i.paddr);
        r.ready_at = cycle + $urandom_range(40, 6);
        r.sent = 0;
        r.err_once = once_err_armed && ((r.paddr & ~64'h3F) == once_err_line);
        if (r.err_once) begin
          once_err_armed = 1'b0;
          once_err_reads++;
        end
        rd_q.push_back(r);
        n_reads_o++;
      end
      if (wr_holding && (!dc_biu_wr_valid_i || dc_biu_wr_req_i != wr_hold)) begin
        $error("lsu_tb_mem: write-back request dropped or changed before accepted");
      end
      wr_holding = dc_biu_wr_valid_i && !dc_biu_wr_ready_o;
      wr_hold = dc_biu_wr_req_i;
      if (dc_biu_wr_valid_i && dc_biu_wr_ready_o) begin
        wr_t w;
        longint unsigned line;
        if (wr_busy[dc_biu_wr_req_i.wbb]) $error("lsu_tb_mem: write ID reused while busy");
        wr_busy[dc_biu_wr_req_i.wbb] = 1'b1;
        line = longint'(dc_biu_wr_req_i.paddr);
        if (line[5:0] != 0) $error("lsu_tb_mem: write-back address not line aligned");
        for (int unsigned b = 0; b < 64; b++) phys_mem[line+b] = dc_biu_wr_req_i.data[8*b+:8];
        w.wbb = dc_biu_wr_req_i.wbb;
        w.ready_at = cycle + $urandom_range(30, 4);
        wr_q.push_back(w);
        n_writebacks_o++;
      end
      if (dev_holding && (!dc_biu_dev_valid_i || dc_biu_dev_req_i != dev_hold)) begin
        $error("lsu_tb_mem: device request dropped or changed before accepted");
      end
      dev_holding = dc_biu_dev_valid_i && !dc_biu_dev_ready_o;
      dev_hold = dc_biu_dev_req_i;
      if (dc_biu_dev_valid_i && dc_biu_dev_ready_o) begin
        if (dev_busy) $error("lsu_tb_mem: second device access while one is outstanding");
        dev_busy = 1;
        dev_req = dc_biu_dev_req_i;
        dev_ready_at = cycle + $urandom_range(15, 3);
        n_dev_o++;
      end

      // ---- Responses for the next cycle
      biu_dc_rd_valid_o <= 1'b0;
      if (cycle - last_beat >= 2) begin
        int ready_idx[$];
        ready_idx.delete();
        for (int i = 0; i < rd_q.size(); i++) if (rd_q[i].ready_at <= cycle) ready_idx.push_back(i);
        if (ready_idx.size() > 0 && $urandom_range(3, 0) != 0) begin
          int i;
          int unsigned beat;
          longint unsigned line;
          wk_line_rd_beat_t bt;
          i = ready_idx[$urandom_range(ready_idx.size()-1, 0)];
          line = rd_q[i].paddr & ~64'h3F;
          beat = (((rd_q[i].paddr >> 4) & 3) + rd_q[i].sent) & 3;
          bt.mshr = 2'(rd_q[i].mshr);
          bt.beat = 2'(beat);
          bt.data = beat_data(line, beat);
          bt.err = in_err(line) || in_part_err_beat(line + 16 * beat) || rd_q[i].err_once;
          bt.last = (rd_q[i].sent == 3);
          biu_dc_rd_valid_o <= 1'b1;
          biu_dc_rd_beat_o  <= bt;
          last_beat = cycle;
          rd_q[i].sent++;
          if (rd_q[i].sent == 4) begin
            rd_busy[rd_q[i].mshr] = 1'b0;
            rd_q.delete(i);
          end
        end
      end
      biu_dc_wr_valid_o <= 1'b0;
      for (int i = 0; i < wr_q.size(); i++) begin
        if (wr_q[i].ready_at <= cycle) begin
          wk_line_wr_rsp_t rsp;
          rsp.wbb  = wr_q[i].wbb;
          rsp.err  = 1'b0;
          rsp.resp = 2'b00;
          biu_dc_wr_valid_o <= 1'b1;
          biu_dc_wr_rsp_o   <= rsp;
          wr_busy[wr_q[i].wbb] = 1'b0;
          wr_q.delete(i);
          break;
        end
      end
      biu_dc_dev_valid_o <= 1'b0;
      if (dev_busy && dev_ready_at <= cycle) begin
        wk_dev_rsp_t rsp;
        longint unsigned a;
        int unsigned n;
        a = longint'(dev_req.paddr);
        n = 1 << dev_req.size;
        rsp.err = in_dev_err(a) || !is_dev(a);
        rsp.rdata = '0;
        if (!rsp.err) begin
          for (int unsigned b = 0; b < n; b++) begin
            if (dev_req.we) dev_mem[a+b] = dev_req.wdata[8*b+:8];
            else rsp.rdata[8*b+:8] = dev_rd(a + b);
          end
        end
        biu_dc_dev_valid_o <= 1'b1;
        biu_dc_dev_rsp_o   <= rsp;
        dev_busy = 0;
      end
      // Random back-pressure
      dc_biu_rd_ready_o  <= ($urandom_range(3, 0) != 0);
      dc_biu_wr_ready_o  <= ($urandom_range(3, 0) == 0);
      dc_biu_dev_ready_o <= ($urandom_range(1, 0) != 0);
    end
  end

endmodule
