// wk_dcache_tb_side: the other read requesters of wk_biu, so that D-cache fills compete for the
// AR channel: I-cache line reads (one per I-cache MSHR) and page-table walker PTE reads, from a
// region the D-cache never writes. Checks (bus interface section): each line read returns four
// beats to its MSHR, critical beat first then wrapping, last on the fourth, with the memory's
// data and the error map's err; each PTE read returns the eight bytes with its err. The AR
// expected on the bus is recorded for the AXI slave's check.
class wk_dcache_tb_side;
  wk_rng rng;
  wk_dcache_tb_memory mem;
  wk_dcache_tb_errmap map;
  wk_dcache_tb_axi_check axi;
  int unsigned rate_pct = 10;
  bit enable = 0;
  // I-cache
  logic ic_valid;
  wk_line_rd_req_t ic_req;
  bit ic_busy[IC_MSHRS];
  longint unsigned ic_addr[IC_MSHRS];
  int unsigned ic_beats[IC_MSHRS];
  // Walkers
  logic [WALKERS-1:0] walk_valid;
  wk_paddr_t [WALKERS-1:0] walk_paddr;
  bit walk_busy[WALKERS];
  int unsigned errors = 0;
  longint unsigned n_ic_reads = 0;
  longint unsigned n_walks = 0;
  longint unsigned n_err = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  function new(longint unsigned seed, wk_dcache_tb_memory mem_h, wk_dcache_tb_errmap map_h,
               wk_dcache_tb_axi_check axi_h);
    rng = new(seed, 4);
    mem = mem_h;
    map = map_h;
    axi = axi_h;
    reset();
  endfunction

  function void fail(string msg);
    errors++;
    $display("[dcache tb] ERROR %0t I-cache/walker port: %s", $realtime, msg);
  endfunction

  function void reset();
    ic_valid = 0;
    ic_req = '0;
    walk_valid = '0;
    walk_paddr = '0;
    for (int m = 0; m < IC_MSHRS; m++) ic_busy[m] = 0;
    for (int w = 0; w < WALKERS; w++) walk_busy[w] = 0;
    last_progress = cycle;
  endfunction

  function bit idle();
    if (ic_valid || walk_valid != 0) return 0;
    for (int m = 0; m < IC_MSHRS; m++) if (ic_busy[m]) return 0;
    for (int w = 0; w < WALKERS; w++) if (walk_busy[w]) return 0;
    return 1;
  endfunction

  local function longint unsigned code_addr();
    return CodeBase + (rng.next() % CodeBytes);
  endfunction

  function void cycle_end(logic ic_ready, logic beat_valid, wk_line_rd_beat_t beat,
                          logic [WALKERS-1:0] walk_ready, logic [WALKERS-1:0] walk_rsp_valid,
                          wk_dev_rsp_t [WALKERS-1:0] walk_rsp);
    tb_axi_expect_t e;
    int unsigned m;
    int unsigned n;
    longint unsigned a;
    cycle++;
    if (idle()) last_progress = cycle;
    if (beat_valid) begin
      m = int'(beat.mshr);
      if (m >= IC_MSHRS || !ic_busy[m]) begin
        fail($sformatf("I-cache beat for MSHR %0d without a read", m));
      end else begin
        n = ic_beats[m];
        a = (ic_addr[m] & ~64'h3F) + 64'(16 * beat.beat);
        if (int'(beat.beat) != ((int'(ic_addr[m][5:4]) + n) & 3) || beat.last != (n == 3)) begin
          fail($sformatf(
               "I-cache beat %0d of %h is quarter %0d last %0d", n, ic_addr[m], beat.beat, beat.last
               ));
        end
        if (beat.err != map.beat_err(a)) fail($sformatf("I-cache beat %h err %0d", a, beat.err));
        if (!beat.err && beat.data !== mem.read_beat(a)) begin
          fail($sformatf("I-cache beat %h data %h, memory %h", a, beat.data, mem.read_beat(a)));
        end
        if (beat.err) n_err++;
        ic_beats[m]++;
        if (ic_beats[m] == 4) begin
          ic_busy[m] = 0;
          last_progress = cycle;
        end
      end
    end
    for (int w = 0; w < WALKERS; w++) begin
      if (walk_rsp_valid[w]) begin
        a = 64'(walk_paddr[w]);
        if (!walk_busy[w]) begin
          fail($sformatf("walker %0d response without a read", w));
        end else begin
          if (walk_rsp[w].err != map.beat_err(a))
            fail($sformatf("PTE read %h err %0d", a, walk_rsp[w].err));
          if (!walk_rsp[w].err && walk_rsp[w].rdata !== mem.read_dw(a)) begin
            fail($sformatf(
                 "PTE read %h returned %h, memory %h", a, walk_rsp[w].rdata, mem.read_dw(a)));
          end
          if (walk_rsp[w].err) n_err++;
          walk_busy[w]  = 0;
          last_progress = cycle;
        end
      end
      if (walk_valid[w] && walk_ready[w]) begin
        walk_valid[w] = 0;
        walk_busy[w]  = 1;
      end
      if (!walk_valid[w] && !walk_busy[w] && enable && rng.chance(rate_pct)) begin
        walk_valid[w] = 1;
        walk_paddr[w] = wk_paddr_t'(code_addr() & ~64'h7);
        n_walks++;
        e.addr = 64'(walk_paddr[w]);
        e.len = 0;
        e.size = 3;
        e.burst = AXI_BURST_INCR;
        e.cache = 4'b0011;
        e.prot = 3'b000;
        e.check_priv = 0;
        e.line_write = 0;
        e.strb = '0;
        axi.expect_read(AXI_RID_WALK0 + w, e);
      end
    end
    if (ic_valid && ic_ready) begin
      m = int'(ic_req.mshr);
      ic_valid = 0;
      ic_busy[m] = 1;
      ic_beats[m] = 0;
      ic_addr[m] = 64'(ic_req.paddr);
    end
    if (!ic_valid && enable && rng.chance(rate_pct)) begin
      for (int i = 0; i < IC_MSHRS; i++) begin
        if (!ic_busy[i] && !ic_valid) begin
          ic_valid = 1;
          ic_req.paddr = wk_paddr_t'(code_addr());
          ic_req.mshr = 2'(i);
          ic_req.instr = 1;
          ic_req.priv = rng.chance(50);
          n_ic_reads++;
          e.addr = 64'(ic_req.paddr) & ~64'hF;
          e.len = 3;
          e.size = 4;
          e.burst = AXI_BURST_WRAP;
          e.cache = AXI_CACHE_WB_ALLOC;
          e.prot = {1'b1, 1'b0, ic_req.priv};
          e.check_priv = 1;
          e.line_write = 0;
          e.strb = '0;
          axi.expect_read(AXI_RID_IMSHR0 + i, e);
        end
      end
    end
    if (!idle() && cycle - last_progress > 20000) begin
      $fatal(1, "[dcache tb] watchdog: I-cache or walker read outstanding for 20000 cycles");
    end
  endfunction
endclass
