// wk_btbpf_env: the test of tb_btbpf. Each cycle it compares the sampled outputs of wk_btbpf
// with the cycle model, clocks the model with the cycle's inputs and plans the next inputs:
// the prediction unit's P1 probe (recent prefetches, program blocks, other addresses), the P3
// check two cycles after a probe that found a reserved entry, initial triggers from program
// blocks, L1-BTB writes (promotions of probe hits and other blocks), the L2-BTB port (grants
// with back-pressure, answers two cycles after the grant), flushes of every kind and the
// enable. Phases: random traffic; trigger pressure with a slow port (queue full, duplicates);
// the enable toggled; fence.i racing requests in the queue, in E2 and in flight; the
// reservation corner case (a probe of the reserved block, then its P3 check, with non-fence
// flushes in the same and adjacent cycles); a reset under traffic; random traffic again; then
// the directed reservation and fence.i races of wk_btbpf_dir.
// Besides the model, two checks independent of it: a P3 check two cycles after a reserved
// probe hits (the section's timing argument; unless the L2-BTB missed, a fence.i came, an
// L1-BTB write of the block freed it or a reservation took it in between), and no probe ever
// hits an entry granted before the last fence.i.
class wk_btbpf_env;
  wk_btbpf_model m;
  wk_btbpf_prog  prog;
  wk_btbpf_dir   dir;
  wk_rng         rng;
  bit            done;
  int unsigned   cyc;
  int unsigned   phase;
  // The last phase: 8 (the fence.i race), 9 with the next release (the drop race)
`ifdef WK_BTBPF_TB_NR
  localparam int unsigned LastPhase = 9;
`else
  localparam int unsigned LastPhase = 8;
`endif
  int unsigned phase_end[LastPhase+1];

  // ---- Inputs of the next cycle
  bit rst_n;
  bit enable;
  wk_flush_t flush;
  logic [63:0] probe_pc;
  wk_bpu_pf_chk_t chk;
  wk_bpu_pf_trig_t trig;
  wk_bpu_pf_l1wr_t l1wr;
  bit gnt;
  wk_bpu_pf_l2rsp_t rsp;
  // Next release: wkctrl.L3BTB and wkctrl.PF_SUPPRESS, the L3-BTB port (answers three cycles
  // after the grant), and the sampled X3 request (set by tb_btbpf)
  bit l3_en;
  bit supp_en;
  bit l3_gnt;
  wk_bpu_pf_l2rsp_t l3_rsp;
  wk_bpu_pf_l2req_t l3_req_o;
  logic [63:0] l3_granted_pc[3];
  bit l3_granted[3];
  int unsigned n_supp_toggles;
  logic [63:0] hot[$];  // biased bidirectional conditionals

  // ---- Bookkeeping of the environment
  logic [63:0] granted_pc[3];  // grant pc 0, 1, 2 cycles ago
  bit granted[3];
  logic [63:0] recent[$];  // recently granted blocks
  logic [63:0] recent_hits[$];  // recent probe hits
  wk_bpu_pf_chk_t chk_due[2];  // P3 checks 1 and 2 cycles ahead
  bit chk_due_expect[2];
  longint last_fence;
  longint grant_cycle[logic [63:0]];
  bit grant_hit[logic [63:0]];
  longint l1wr_cycle[logic [63:0]];
  bit grant_l3[logic [63:0]];
  int unsigned n_chk_claim;
  int unsigned n_corner;
  int unsigned n_corner_flush;
  int unsigned n_resets;
  int unsigned n_fence_e2;
  int unsigned n_fence_queue;

  // ---- Knobs of the phase
  int unsigned p_trig;
  int unsigned p_gnt;
  int unsigned p_l1wr;
  int unsigned p_flush;
  int unsigned p_fence;

  function new(longint unsigned seed);
    m = new();
    prog = new(seed);
    dir = new(seed);
    rng = new(seed, 3);
    done = 0;
    cyc = 0;
    phase = 0;
    // Phase ends (cycles): random, pressure, enable, fence racing, corner case, reset, random;
    // the directed phases (wk_btbpf_dir: reservation race, fence.i race) end when their
    // trials are done, at the latest at these cycles (an error).
`ifdef WK_BTBPF_TB_NR
    // and the drop race (wk_btbpf_dir, phase 9)
    phase_end = '{8000, 12000, 16000, 22000, 27000, 27200, 36000, 42000, 46000, 52000};
`else
    phase_end = '{8000, 12000, 16000, 22000, 27000, 27200, 36000, 42000, 46000};
`endif
    rst_n = 0;
    enable = 1;
    flush = '0;
    probe_pc = '0;
    chk = '0;
    trig = '0;
    l1wr = '0;
    gnt = 0;
    rsp = '0;
    l3_en = 1;
    supp_en = 1;
    l3_gnt = 0;
    l3_rsp = '0;
    l3_req_o = '0;
    foreach (l3_granted[i]) l3_granted[i] = 0;
    // The suppression phase (6) triggers mostly from a few biased bidirectional conditionals
    foreach (prog.blocks[i]) begin
      logic [63:0] b;
      b = prog.blocks[i];
      if (hot.size() < 8 && prog.entry[b].br_type == BR_COND && prog.entry[b].alt && prog.in_l2[b])
        hot.push_back(b);
    end
    last_fence = -100;
    foreach (granted[i]) granted[i] = 0;
    foreach (chk_due[i]) chk_due[i] = '0;
    foreach (chk_due_expect[i]) chk_due_expect[i] = 0;
    knobs();
  endfunction

  function void knobs();
    p_trig  = 40;
    p_gnt   = 60;
    p_l1wr  = 15;
    p_flush = 3;
    p_fence = 0;
    case (phase)
      0: p_fence = 1;
      1: begin
        p_trig = 90;
        p_gnt  = 10;
      end
      2: p_fence = 1;
      3: begin
        p_fence = 6;
        p_gnt   = 80;
      end
      4: begin
        p_trig  = 70;
        p_gnt   = 90;
        p_flush = 0;
      end
`ifdef WK_BTBPF_TB_NR
      // Suppression: many triggers, no fence.i and few L1-BTB writes, so that the buffer fills
      // and its entries leave by reservation (unused, the probes rarely find them)
      6: begin
        p_trig = 80;
        p_l1wr = 5;
      end
`else
      6: p_fence = 1;
`endif
      default: ;
    endcase
  endfunction

  // ---- Compare the outputs of the cycle with the model
  function void compare(wk_bpu_pf_probe_t probe_o, wk_bpu_pf_late_t chk_o, wk_bpu_pf_l2req_t req_o,
                        bit busy_o, wk_events_t evt_o);
    wk_events_t ev;
    bit probe_bad;
    bit chk_bad;
    probe_bad = probe_o.hit !== m.probe.hit || probe_o.pend !== m.probe.pend ||
        ((m.probe.hit || m.probe.pend) && probe_o.idx !== m.probe.idx) ||
        (m.probe.hit && probe_o.data !== m.probe.data);
    chk_bad = chk_o.hit !== m.chk.hit || (m.chk.hit && chk_o.data !== m.chk.data);
`ifdef WK_BTBPF_TB_NR
    // The L2 way only with l2_valid (an entry filled from the L3-BTB has none)
    probe_bad |= m.probe.hit && (probe_o.l2_valid !== m.probe.l2_valid ||
        (m.probe.l2_valid && probe_o.l2_way !== m.probe.l2_way));
    chk_bad |= m.chk.hit && (chk_o.l2_valid !== m.chk.l2_valid ||
        (m.chk.l2_valid && chk_o.l2_way !== m.chk.l2_way));
`else
    probe_bad |= m.probe.hit && probe_o.l2_way !== m.probe.l2_way;
    chk_bad |= m.chk.hit && chk_o.l2_way !== m.chk.l2_way;
`endif
    if (probe_bad)
      tb_error($sformatf(
               {
                 "probe %h: dut hit %b pend %b idx %0d way %0d data %h, ",
                 "model hit %b pend %b idx %0d way %0d data %h"
               },
               probe_pc,
               probe_o.hit,
               probe_o.pend,
               probe_o.idx,
               probe_o.l2_way,
               probe_o.data,
               m.probe.hit,
               m.probe.pend,
               m.probe.idx,
               m.probe.l2_way,
               m.probe.data
               ));
    if (chk_bad)
      tb_error(
          $sformatf(
          "check idx %0d pc %h: dut hit %b, model hit %b", chk.idx, chk.pc, chk_o.hit, m.chk.hit));
    if (req_o.valid !== m.req.valid || (m.req.valid && req_o.pc[63:1] !== m.req.pc[63:1]))
      tb_error($sformatf(
               "L2 request: dut %b %h, model %b %h", req_o.valid, req_o.pc, m.req.valid, m.req.pc));
    if (busy_o !== m.busy) tb_error($sformatf("clock enable: dut %b, model %b", busy_o, m.busy));
    ev = '0;
    ev[EVT_BTB_PF_ISSUE] = m.evt_issue_q;
`ifdef WK_BTBPF_TB_NR
    ev[EVT_L3BTB_PF_HIT] = m.evt_l3hit_q;
    ev[EVT_PF_SUPPRESS]  = m.evt_supp_q;
    ev[EVT_PFB_UNUSED]   = m.evt_unused_q;
    if (l3_req_o.valid !== m.l3req.valid || (m.l3req.valid && l3_req_o.pc[63:1] !==
        m.l3req.pc[63:1]))
      tb_error($sformatf(
               "L3 request: dut %b %h, model %b %h",
               l3_req_o.valid,
               l3_req_o.pc,
               m.l3req.valid,
               m.l3req.pc
               ));
`endif
    if (evt_o !== ev) tb_error($sformatf("events: dut %h, model %h", evt_o, ev));
  endfunction

  // ---- Checks independent of the model
  function void side_checks(wk_bpu_pf_probe_t probe_o, wk_bpu_pf_late_t chk_o);
    if (chk.valid && chk_due_expect[0]) begin
      n_chk_claim++;
      if (!chk_o.hit)
        tb_error($sformatf(
                 "P3 check of block %h two cycles after it was found reserved: no hit", chk.pc));
    end
    if (probe_o.hit) begin
      if (!grant_cycle.exists(
              probe_pc
          ) || grant_cycle[probe_pc] <= last_fence ||
              grant_cycle[probe_pc] + 3 > longint'(tb_cycle))
        tb_error($sformatf("probe hit on block %h not prefetched since the last fence.i", probe_pc
                 ));
    end
  endfunction

  function void record_outputs(wk_bpu_pf_probe_t probe_o);
    if (probe_o.hit) begin
      recent_hits.push_back(probe_pc);
      if (recent_hits.size() > 8) void'(recent_hits.pop_front());
    end
    // A reserved block: its P3 check comes two cycles later, as the prediction unit sends it.
    chk_due[0] = chk_due[1];
    chk_due_expect[0] = chk_due_expect[1];
    chk_due[1] = '0;
    chk_due_expect[1] = 0;
    if (probe_o.pend) begin
      chk_due[1].valid = 1'b1;
      chk_due[1].idx = probe_o.idx;
      chk_due[1].pc = probe_pc;
      chk_due_expect[1] = grant_cycle.exists(probe_pc) && grant_hit[probe_pc] &&
          grant_cycle[probe_pc] > last_fence &&
          !(l1wr_cycle.exists(probe_pc) && l1wr_cycle[probe_pc] >= grant_cycle[probe_pc]);
    end
  endfunction

  // ---- One cycle: outputs sampled after the inputs were driven
  function void cycle(wk_bpu_pf_probe_t probe_o, wk_bpu_pf_late_t chk_o, wk_bpu_pf_l2req_t req_o,
                      bit busy_o, wk_events_t evt_o);
    bit fence;
    tb_cycle++;
    cyc++;
    fence = flush.valid && flush.kind == FLUSH_FENCE_I;
    if (!rst_n) begin
      m.reset();
    end else begin
      m.eval(probe_pc, chk, trig.valid, enable, fence);
      compare(probe_o, chk_o, req_o, busy_o, evt_o);
      side_checks(probe_o, chk_o);
      if (phase >= 7) dir.observe(phase, probe_pc, probe_o, chk, chk_o, req_o);
      record_outputs(probe_o);
      if (fence) begin
        if (m.e2_valid) n_fence_e2++;
        if (m.q.size() != 0) n_fence_queue++;
      end
      // Bookkeeping of the grant (before the model's clock, which consumes the request)
      if (gnt && m.req.valid) begin
        grant_cycle[m.req.pc] = longint'(tb_cycle);
        grant_hit[m.req.pc]   = answer(m.req.pc).hit;
`ifdef WK_BTBPF_TB_NR
        // An L2-BTB miss that goes on to the L3-BTB arrives later than the timing claim
        if (!grant_hit[m.req.pc]) grant_l3[m.req.pc] = 1;
`endif
        recent.push_back(m.req.pc);
        if (recent.size() > 12) void'(recent.pop_front());
      end
      if (l1wr.valid) l1wr_cycle[{l1wr.pc[63:1], 1'b0}] = longint'(tb_cycle);
      if (phase == 4 && probe_o.pend && flush.valid) n_corner_flush++;
      // A reservation that takes the entry a due P3 check names voids the timing claim (a
      // small buffer whose other entries are all reserved).
      // So does an L1-BTB write of the block before the check (it frees an arrived entry).
      for (int k = 0; k < 2; k++) begin
        if (gnt && m.req.valid && chk_due[k].valid && m.victim == int'(chk_due[k].idx))
          chk_due_expect[k] = 0;
        if (l1wr.valid && chk_due[k].valid && l1wr.pc[63:1] == chk_due[k].pc[63:1])
          chk_due_expect[k] = 0;
      end
`ifdef WK_BTBPF_TB_NR
      m.clock(enable, flush, probe_pc, trig, l1wr, gnt, rsp, supp_en, l3_en, l3_gnt, l3_rsp);
`else
      m.clock(enable, flush, probe_pc, trig, l1wr, gnt, rsp);
`endif
      // A fence.i ends with this cycle: every grant up to it is stale.
      if (fence) begin
        last_fence = longint'(tb_cycle);
        foreach (chk_due_expect[i]) chk_due_expect[i] = 0;
      end
    end
    plan();
  endfunction

  // ---- The inputs of the next cycle
  // The L2-BTB's answer: from the program, or for a block of a directed trial from its table.
  function wk_bpu_pf_l2rsp_t answer(logic [63:0] pc);
    return dir.known(pc) ? dir.answer(pc) : prog.answer(pc);
  endfunction

  function void plan();
    bit req_next;
    int unsigned p_recent;
    // Phase changes; a directed phase ends with its last trial
    bit dir_done;
    dir_done = (phase == 7 && dir.race_done) || (phase == 8 && dir.fence_done);
`ifdef WK_BTBPF_TB_NR
    dir_done |= phase == 9 && dir.drop_done;
`endif
    if (dir_done) begin
      phase++;
      dir.trial = 0;
      dir.state = 0;
    end else if (cyc >= phase_end[phase]) begin
      if (phase >= 7) tb_error($sformatf("directed phase %0d did not finish its trials", phase));
      phase++;
      knobs();
    end
    if (phase >= LastPhase + 1) begin
      done = 1;
      return;
    end
    // Grant pipeline of the environment: answers two cycles after the grant
    granted[2] = granted[1];
    granted_pc[2] = granted_pc[1];
    granted[1] = granted[0];
    granted_pc[1] = granted_pc[0];
    granted[0] = gnt && m.req.valid && rst_n;
    granted_pc[0] = m.req.pc;
`ifdef WK_BTBPF_TB_NR
    // The L3-BTB port: answers three cycles after the grant (the request sampled this cycle;
    // the model has consumed its grant)
    l3_granted[2] = l3_granted[1];
    l3_granted_pc[2] = l3_granted_pc[1];
    l3_granted[1] = l3_granted[0];
    l3_granted_pc[1] = l3_granted_pc[0];
    l3_granted[0] = l3_gnt && l3_req_o.valid && rst_n;
    l3_granted_pc[0] = l3_req_o.pc;
`endif

    // Reset under traffic: three cycles low at the start of phase 5, and at the start of the
    // test; the environment's in-flight bookkeeping is dropped with it.
    rst_n = !(cyc < 3 || (phase == 5 && cyc < phase_end[4] + 3));
    if (!rst_n) begin
      foreach (granted[i]) granted[i] = 0;
`ifdef WK_BTBPF_TB_NR
      foreach (l3_granted[i]) l3_granted[i] = 0;
`endif
      foreach (chk_due[i]) chk_due[i] = '0;
      foreach (chk_due_expect[i]) chk_due_expect[i] = 0;
      grant_cycle.delete();
      grant_hit.delete();
      if (cyc > 3) n_resets++;
    end

    // Directed phases: every input from wk_btbpf_dir; the answer of a grant as below
    if (phase >= 7) begin
      enable = 1;
`ifdef WK_BTBPF_TB_NR
      // The race and fence trials run without the L3-BTB (their timing is the L2-BTB's); the
      // drop race (phase 9) sets its own enable. Suppression off: no trigger is dropped.
      l3_en   = (phase == 9) ? dir.l3_on : 0;
      supp_en = 0;
      l3_gnt  = 0;
`endif
      dir.plan(this, phase);
      rsp = '0;
      if (granted[1]) rsp = answer(granted_pc[1]);
`ifdef WK_BTBPF_TB_NR
      l3_rsp = '0;
      if (l3_granted[2]) l3_rsp = l3_answer(l3_granted_pc[2]);
`endif
      return;
    end

    // Enable: toggled in phase 2
    if (phase == 2) begin
      if (rng.chance(2)) enable = !enable;
    end else begin
      enable = 1;
    end

    // Flush: non-fence kinds have no effect on the prefetcher; fence.i empties it
    flush = '0;
    flush.pc = {32'h8000_0000, rng.range(0, 32'hFFFF) << 2};
    if (rng.chance(p_fence)) begin
      flush.valid = 1'b1;
      flush.kind  = FLUSH_FENCE_I;
    end else if (rng.chance(p_flush)) begin
      flush.valid = 1'b1;
      flush.kind  = wk_flush_kind_e'(rng.range(0, 3));
    end
    // Fence racing (phase 3): a fence.i one to three cycles after a grant, so that it meets
    // the read in R1 or R2, or with the request in E2
    if (phase == 3 && granted[0] && rng.chance(30)) begin
      flush.valid = 1'b1;
      flush.kind  = FLUSH_FENCE_I;
    end
    if (phase == 3 && m.e2_valid && rng.chance(5)) begin
      flush.valid = 1'b1;
      flush.kind  = FLUSH_FENCE_I;
    end

    // P1 probe
    p_recent = 45;
`ifdef WK_BTBPF_TB_NR
    // Phase 6 probes the prefetched blocks rarely, so that their entries leave unused
    if (phase == 6) p_recent = 3;
`endif
    if (recent.size() != 0 && rng.chance(p_recent))
      probe_pc = recent[rng.range(0, recent.size()-1)];
    else if (rng.chance(70)) probe_pc = prog.pick();
    else probe_pc = {32'h8000_0000, rng.range(0, 32'hFFFF) << 1};
    // Corner case (phase 4): probe the block granted last cycle (reserved, not arrived) with a
    // non-fence flush (a mispredict or trap redirect) in the same or an adjacent cycle
    if (phase == 4 && (granted[0] || granted[1])) begin
      probe_pc = granted[0] ? granted_pc[0] : granted_pc[1];
      n_corner++;
      if (rng.chance(50)) begin
        flush.valid = 1'b1;
        flush.kind  = rng.chance(50) ? FLUSH_TRAP : FLUSH_REPLAY;
      end
    end

    // P3 check: the one due, else sometimes a random one
    chk = '0;
    chk.idx = PfIdxW'(rng.range(0, PfbEntries - 1));
    chk.pc = prog.pick();
    if (chk_due[0].valid) begin
      chk = chk_due[0];
    end else if (rng.chance(10)) begin
      chk.valid = 1'b1;
      if (recent.size() != 0 && rng.chance(50)) chk.pc = recent[rng.range(0, recent.size()-1)];
    end

    // Initial trigger: a program block in the L2-BTB with its entry and a direction
    trig = '0;
    trig.pc = prog.pick();
    trig.data = prog.entry[trig.pc];
    trig.taken = (trig.data.br_type != BR_COND) || rng.chance(50);
    trig.valid = rng.chance(p_trig) && prog.in_l2[trig.pc];
`ifdef WK_BTBPF_TB_NR
    // A biased direction (its counter saturated) for most of the blocks that prog marks so
    trig.biased = prog.biased[trig.pc] ? rng.chance(90) : rng.chance(10);
    // wkctrl.L3BTB and wkctrl.PF_SUPPRESS: on, toggled now and then in the enable phase
    if (phase == 2 && rng.chance(1)) begin
      l3_en = !l3_en;
      n_supp_toggles++;
    end
    if (phase == 2 && rng.chance(1)) supp_en = !supp_en;
    if (phase != 2) begin
      l3_en   = 1;
      supp_en = 1;
    end
    if (phase == 6 && hot.size() != 0 && rng.chance(70)) begin
      trig.pc = hot[rng.range(0, hot.size()-1)];
      trig.data = prog.entry[trig.pc];
      trig.taken = rng.chance(90);
      trig.biased = 1'b1;
      trig.valid = rng.chance(p_trig);
    end
`endif

    // L1-BTB write: a promotion of a recent probe hit, or another block
    l1wr = '0;
    l1wr.pc = (recent_hits.size() != 0 && rng.chance(50)) ?
        recent_hits[rng.range(0, recent_hits.size()-1)] : prog.pick();
    l1wr.way = L1Ways'(1) << rng.range(0, L1Ways - 1);
    l1wr.valid = rng.chance(p_l1wr);

    // L2-BTB port: grant with back-pressure; the answer of the grant two cycles ago
    req_next = m.e2_valid && m.can_reserve() && rst_n;
    gnt = req_next && rng.chance(p_gnt);
    rsp = '0;
    rsp.hit = rng.chance(50);
    rsp.way = PfL2WayW'(rng.range(0, L2Ways - 1));
    rsp.data = prog.entry[prog.pick()];
    if (granted[1]) rsp = answer(granted_pc[1]);
`ifdef WK_BTBPF_TB_NR
    // L3-BTB port: the X3 request (from the model's state after the clock), granted with
    // back-pressure; none while wkctrl.L3BTB is clear (the prediction unit grants nothing then)
    l3_gnt = m.x3.valid && !m.x3.granted && rst_n && l3_en && rng.chance(p_gnt);
    l3_rsp = '0;
    l3_rsp.hit = rng.chance(50);
    l3_rsp.data = prog.entry[prog.pick()];
    if (l3_granted[2]) l3_rsp = l3_answer(l3_granted_pc[2]);
`endif
  endfunction

`ifdef WK_BTBPF_TB_NR
  // The L3-BTB's answer: from the program, or for a block of a directed trial from its table.
  function wk_bpu_pf_l2rsp_t l3_answer(logic [63:0] pc);
    return dir.known(pc) ? dir.l3_answer(pc) : prog.l3_answer(pc);
  endfunction
`endif

  // ---- Cover points: every mechanism of the section must have occurred
  function void cover_point(string name, int unsigned n, int unsigned min);
    $display("COVER %-40s %8d (min %0d)", name, n, min);
    if (n < min) tb_error($sformatf("cover point %s below its minimum", name));
  endfunction

  function void report();
    cover_point("initial triggers", m.n_init_trig, 100);
    cover_point("allocations: conditional", m.n_init_addr[int'(BR_COND)], 10);
    cover_point("allocations: call", m.n_init_addr[int'(BR_CALL)], 10);
    cover_point("allocations: indirect call", m.n_init_addr[int'(BR_ICALL)], 5);
    cover_point("allocation reuses a live slot", m.n_alloc_reuse, 10);
    cover_point("allocation and chain trigger, same slot", m.n_alloc_and_chain_same_slot, 1);
    cover_point("chain triggers", m.n_chain_trig, 100);
    cover_point("chain triggers alive", m.n_chain_alive, 50);
    cover_point("chain triggers of an ended chain (lap)", m.n_chain_dead_lap, 5);
    cover_point("chain triggers past the depth", m.n_chain_dead_depth, 1);
    cover_point("chains reaching the depth", m.n_depth_reached, 1);
    cover_point("chain triggers with two addresses", m.n_chain_two, 10);
    cover_point("duplicates of a queue entry", m.n_dup_queue, 10);
    cover_point("duplicates of E2", m.n_dup_e2, 1);
    cover_point("duplicates of a buffer entry", m.n_dup_pb, 10);
    cover_point("duplicates among candidates", m.n_dup_cand, 0);
    cover_point("queue full drops", m.n_q_full_drop, 10);
    cover_point("cancels by the L1-BTB shadow", m.n_cancel_l1, 10);
    cover_point("cancels by the buffer shadow", m.n_cancel_pb, 0);
    cover_point("cancels by E2", m.n_cancel_e2, 0);
    cover_point("grants (reservations)", m.n_grant, 100);
    cover_point("reservations replacing an arrived entry", m.n_victim_arrived, 10);
    cover_point("cycles with no entry to reserve", m.n_req_blocked, 0);
    cover_point("fills", m.n_fill, 50);
    cover_point("frees (L2-BTB miss)", m.n_free, 10);
    cover_point("answers dropped by the generation", m.n_gen_drop, 5);
    cover_point("fence.i", m.n_fence, 20);
    cover_point("fence.i with a read in flight", m.n_fence_inflight, 5);
    cover_point("fence.i with a request in E2", n_fence_e2, 5);
    cover_point("fence.i with a queued address", n_fence_queue, 5);
    cover_point("L1-BTB write invalidations", m.n_l1_inval, 10);
    cover_point("probe hits", m.n_probe_hit, 50);
    cover_point("probe finds a reserved entry", m.n_probe_pend, 20);
    cover_point("P3 checks after a reserved probe (claim)", n_chk_claim, 10);
    cover_point("corner case: reserved block probed", n_corner, 20);
    cover_point("corner case: with a flush in the cycle", n_corner_flush, 5);
    cover_point("triggers while disabled", m.n_trig_disabled, 10);
    cover_point("resets under traffic", n_resets, 1);
`ifdef WK_BTBPF_TB_NR
    cover_point("suppressed triggers", m.n_supp_drop, 10);
    cover_point("suppressed triggers without an address", m.n_supp_drop_noaddr, 0);
    cover_point("biased triggers not suppressed (counter)", m.n_supp_biased_unsat, 10);
    cover_point("suppression trainings (unused)", m.n_train, 20);
    cover_point("suppression untrainings (used)", m.n_untrain, 10);
    cover_point("training events lost (one write a cycle)", m.n_train_lost, 0);
    cover_point("aging steps", m.n_age, 100);
    cover_point("aging steps skipped for a training", m.n_age_skipped, 0);
    cover_point("tests of a counter trained the cycle before", m.n_supp_test_after_train, 1);
    cover_point("tests of a counter aged the cycle before", m.n_supp_test_after_age, 0);
    cover_point("unused evictions", m.n_unused_evict, 10);
    cover_point("unused L1-BTB invalidations", m.n_unused_inval, 5);
    cover_point("used departures", m.n_used_leave, 10);
    cover_point("drop marks (L1-BTB write of a reserved entry)", m.n_drop_mark, 5);
    cover_point("reservations freed by their drop mark", m.n_drop_free, 5);
    cover_point("enable toggles (L3-BTB)", n_supp_toggles, 2);
    if (HasL3) begin
      cover_point("L2-BTB misses into X3", m.n_x3_enter, 20);
      cover_point("L2-BTB misses freed, X3 busy", m.n_x3_busy_free, 1);
      cover_point("X3 fills (L3-BTB hits)", m.n_x3_fill, 10);
      cover_point("X3 misses", m.n_x3_miss, 5);
      cover_point("X3 answers dropped by the generation", m.n_x3_gen_drop, 0);
      cover_point("X3 requests withdrawn by fence.i", m.n_x3_withdrawn, 1);
      cover_point("X3 chain triggers lost to an R2 fill", m.n_x3_chain_lost, 0);
      cover_point("X3 cycles waiting for the grant", m.n_x3_wait, 10);
    end
`endif
    dir.report(this);
  endfunction
endclass
