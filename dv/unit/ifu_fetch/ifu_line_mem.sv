// ifu_line_mem: behavioural bus interface for I-cache line reads (doc/biu.rst, line fill):
// takes wk_line_rd_req_t with random backpressure, answers each after a random latency with
// four 16-bit-parcel beats from the image, critical beat first and wrapping, interleaved at
// random with the beats of other outstanding requests (out of order across IDs, in order
// within one). A request to an error line gets SLVERR on one random beat. The line is read
// from the image when the request is taken, so a fill in flight across a code change returns
// the old bytes, as a read issued before a D-cache clean would. Checks that no MSHR index has
// two reads outstanding and that no read leaves for a line outside cacheable memory.
import wk_pkg::*;

class ifu_line_mem;

  typedef struct {
    wk_line_rd_req_t   req;
    int unsigned       ready_at;    // cycle of the first beat
    int unsigned       beats_sent;
    int unsigned       err_beat;
    logic [3:0][127:0] data;        // the line when the request was taken
  } pending_t;

  ifu_image img;
  pending_t pend[$];
  int unsigned cycle;
  int unsigned max_latency;
  int unsigned ready_pct;  // per cent of cycles with ready high
  int unsigned requests;
  int unsigned errors;

  function new(ifu_image image);
    img = image;
    max_latency = 30;
    ready_pct = 70;
  endfunction

  function automatic bit ready();
    return ($urandom % 100) < ready_pct;
  endfunction

  function automatic void take(wk_line_rd_req_t req);
    pending_t p;
    foreach (pend[i]) begin
      if (pend[i].req.mshr == req.mshr) begin
        $display("ERROR: line read for MSHR %0d while one is outstanding", req.mshr);
        errors++;
      end
    end
    if (!req.instr) begin
      $display("ERROR: line read without the instruction bit");
      errors++;
    end
    // Fetch from device or absent memory is an access fault and must never reach the bus.
    if (!img.cacheable({8'b0, req.paddr})) begin
      $display("ERROR: line read of %h outside cacheable memory", req.paddr);
      errors++;
    end
    p.req = req;
    p.ready_at = cycle + 2 + ($urandom % max_latency);
    p.beats_sent = 0;
    p.err_beat = img.err_line.exists(64'(req.paddr) >> 6) ? ($urandom % 4) : 4;
    for (int q = 0; q < 4; q++) begin
      for (int j = 0; j < 8; j++) begin
        p.data[q][16*j+:16] = img.parcel({8'b0, req.paddr[55:6], 6'b0} + 64'(16 * q + 2 * j));
      end
    end
    pend.push_back(p);
    requests++;
  endfunction

  // The beat of this cycle, if any (called once per cycle).
  function automatic logic next_beat(output wk_line_rd_beat_t beat);
    int cand[$];
    int k;
    logic [1:0] q;
    cycle++;
    beat = '0;
    foreach (pend[i]) if (pend[i].ready_at <= cycle) cand.push_back(i);
    if (cand.size() == 0 || ($urandom % 4 == 0)) return 1'b0;
    k = cand[$urandom%cand.size()];
    q = pend[k].req.paddr[5:4] + 2'(pend[k].beats_sent);
    beat.mshr = pend[k].req.mshr;
    beat.beat = q;
    beat.data = pend[k].data[q];
    beat.err = (pend[k].beats_sent == pend[k].err_beat);
    beat.last = (pend[k].beats_sent == 3);
    pend[k].beats_sent++;
    if (beat.last) pend.delete(k);
    return 1'b1;
  endfunction

  function automatic bit idle();
    return pend.size() == 0;
  endfunction
endclass
