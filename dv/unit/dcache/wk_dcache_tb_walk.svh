// wk_dcache_tb_walk: plays one page-table walker (ID 0) on wk_dcache's walker port (data cache
// section, Walker port): one op at a time, offered until taken (valid/ready), its result
// awaited on the walker's own index, and the wake-up recorded. One call of cycle_end() per core
// clock edge with what the cache showed in the cycle that ends. It tells the LSU model about
// the MSHR a walker's A/D update allocates and about the word an update writes, so the model's
// MSHR and memory references stay exact. Checks: a result only for an op in flight and only
// on index 0, at most one per op; DCW_DONE carries the reference word with A (and D) set.
class wk_dcache_tb_walk;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;

  wk_dcache_tb_lsu lsu;
  int unsigned errors = 0;

  // Drive of the next cycle
  bit valid = 0;
  wk_dcw_req_t req = '0;
  // State of the op
  bit inflight = 0;  // taken, no result yet
  bit got = 0;  // the op's result arrived
  wk_dcw_rsp_t rsp = '0;
  bit wake_seen = 0;  // a wake-up came in or after the cycle of the last result
  longint unsigned cycle = 0;
  longint unsigned n_ops = 0;

  function new(wk_dcache_tb_lsu lsu_h);
    lsu = lsu_h;
  endfunction

  function void fail(string msg);
    errors++;
    $display("[dcache tb] ERROR walker, core cycle %0d: %s", cycle, msg);
  endfunction

  function void reset();
    valid = 0;
    req = '0;
    inflight = 0;
    got = 0;
    wake_seen = 0;
  endfunction

  // Offer an op from the next cycle on; its result is awaited with got.
  function void offer(wk_dcw_kind_e kind, longint unsigned pa, logic [63:0] pte, bit set_d);
    if (valid || inflight) fail("walker op offered while one is in flight");
    req = '0;
    req.kind = kind;
    req.id = '0;
    req.paddr = wk_paddr_t'(pa);
    req.syn = (DC_VIDX_W > PAGE_OFF_W) ? pa[PAGE_OFF_W] : 1'b0;
    req.pte = pte;
    req.set_d = set_d;
    valid = 1;
    got = 0;
    wake_seen = 0;
    n_ops++;
  endfunction

  // The A/D update's word: the reference word with A and, with set_d, D set
  function logic [63:0] ad_word(logic [63:0] old, bit set_d);
    logic [63:0] w = old;
    w[PteA] = 1'b1;
    if (set_d) w[PteD] = 1'b1;
    return w;
  endfunction

  // drove, ready, rsp and wake: the port in the cycle that ends (drove: the valid the cache saw,
  // which an offer made at this very edge is not yet); alloc and alloc_idx: a walker's A/D
  // update allocated that MSHR at this edge. Call after the LSU model's cycle_end.
  function void cycle_end(bit drove, bit ready, wk_dcw_rsp_t [DCW_N-1:0] rsps, bit wake, bit alloc,
                          int unsigned alloc_idx);
    cycle++;
    if (alloc) begin
      if (!inflight) fail("MSHR allocation by a walker op that is not in flight");
      else
        lsu.note_walk_alloc(alloc_idx, 64'(req.paddr), set_of(
                            DC_VIDX_W'({req.syn, req.paddr[PAGE_OFF_W-1:0]})));
    end
    for (int i = 1; i < DCW_N; i++) begin
      if (rsps[i].valid) fail($sformatf("result on walker index %0d, which offered nothing", i));
    end
    if (rsps[0].valid) begin
      if (!inflight) begin
        fail($sformatf("walker result %s with no op in flight", rsps[0].outcome.name()));
      end
      inflight = 0;
      got = 1;
      rsp = rsps[0];
      wake_seen = wake;
      if (rsp.outcome == DCW_DONE) begin
        logic [63:0] want = ad_word(lsu.ref_word(64'(req.paddr)), req.set_d);
        if (req.kind != DCW_AD) fail("DCW_DONE for a PTE read");
        else if (rsp.data !== want) begin
          fail($sformatf("DCW_DONE data %h, reference %h", rsp.data, want));
        end
        lsu.note_walk_write(64'(req.paddr), rsp.data);
      end
    end else if (wake) begin
      wake_seen = 1;
    end
    if (drove && ready) begin
      if (!valid) fail("walker port valid without an op offered");
      valid = 0;
      inflight = 1;
    end
  endfunction
endclass
