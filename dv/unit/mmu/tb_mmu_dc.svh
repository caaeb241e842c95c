// tb_mmu_dc: model of the D-cache's walker port (doc/dcache.rst, Walker port) for the MMU unit
// testbench: valid/ready ops of the walkers (DCW_RD, DCW_AD), one result per op on the walker's
// index after a random latency, and the wake-up pulse. The cache is a set of lines, each in one
// state: absent, held in a synonym set (0 or 1), being filled by an MSHR (its beat arrived or
// not, with or without a bus error), in the write-back buffer, or a fill that ended with a bus
// error. The data of every line is the memory image the reference model reads (tb_mmu_image),
// so a PTE from the cache is the same value as from memory, and an A/D update that is written
// goes into the image. A read: DATA (held in the probed set, or the MSHR's beat arrived), MEM
// (absent), ALIAS (held in the other set), WAIT (MSHR without its beat, write-back buffer), FAULT
// (the MSHR's beat has a bus error: a line of the image's bus-error ranges, or a fill that fails
// once; a phase may ask for one on each walker's next read), RETRY at random. An update: DONE
// (held in the probed set and equal to the PTE the walk read: A, and D with set_d, written),
// CHANGED (differs; at random the model first rewrites the PTE, as a store of this hart would),
// WAIT (absent or in the other set: an MSHR is allocated; MSHR or write-back buffer), FAULT
// (the fill it waited for ended with a bus error), RETRY at random. Fills and write-backs end
// after a random time with a wake-up; spurious wake-ups besides. Lines change state at random
// (evictions, fills).
// Checks of the walker side: an op only from a walker with none in flight, aligned; after
// ALIAS the same read offered with syn toggled; after WAIT the same op not offered before a
// wake-up; after FAULT of an update no further update of that walk.
class tb_mmu_dc;

  localparam int unsigned MaxW = 2;
  localparam u64_t StaleWin = 1000;
  // Line states
  localparam int unsigned LAbsent = 0;
  localparam int unsigned LHeld = 1;
  localparam int unsigned LFill = 2;
  localparam int unsigned LWbb = 3;
  localparam int unsigned LFailed = 4;
  // Outcomes (wk_dcw_out_e)
  localparam int unsigned ODATA = 0;
  localparam int unsigned OMEM = 1;
  localparam int unsigned OALIAS = 2;
  localparam int unsigned ORETRY = 3;
  localparam int unsigned OWAIT = 4;
  localparam int unsigned OFAULT = 5;
  localparam int unsigned ODONE = 6;
  localparam int unsigned OCHANGED = 7;

  typedef struct {
    int unsigned kind;   // DcOpRd, DcOpAd
    int unsigned id;
    u64_t        paddr;
    bit          syn;
    u64_t        pte;
    bit          set_d;
  } op_t;

  tb_mmu_image img;
  tb_mmu_ref ref_m;
  tb_mmu_ptgen gen;
  int unsigned n_walk;
  bit has_syn;  // the cache has a synonym bit (edge configuration)

  // Settings of a phase
  bit mem_only;  // every read DCW_MEM (directed trials of the memory path)
  int unsigned ready_pct;
  int unsigned retry_pct;
  int unsigned changed_pct;  // an update that would be written is answered CHANGED instead
  int unsigned fail_pct;  // an MSHR an update allocates ends with a bus error
  int unsigned ad_miss_pct;  // the line of an update was evicted since the walk read it
  int unsigned p_held;  // first state of a line (per cent): held, fill, write-back
  int unsigned p_fill;
  int unsigned p_wbb;
  int unsigned p_alias;  // a held line sits in the other synonym set
  int unsigned lat_max;  // result latency 1 to lat_max (most two, as the cache's M3)
  int unsigned fill_max;  // an MSHR or write-back ends 2 to fill_max cycles later
  int unsigned churn_pct;  // per cycle, one line changes state
  int unsigned fixed_lat;  // nonzero: every result after exactly this many cycles

  // Lines (by physical line address)
  int unsigned lst[u64_t];
  bit lsyn[u64_t];
  bit lerr[u64_t];  // LFill: the fill ends with a bus error
  u64_t lbeat[u64_t];  // LFill: cycle from which the PTE's beat has arrived
  u64_t ldue[u64_t];  // LFill, LWbb: cycle the MSHR or write-back ends
  u64_t lines[$];  // every line seen (for the random state changes)
  u64_t pend[$];  // lines in LFill or LWbb
  int unsigned force_fail;  // the next fills an update allocates end with a bus error
  // Per walker: its next read finds the line in another requester's fill that ends with a
  // bus error, whose beat has arrived (a DCW_FAULT of a read on each walker in every phase
  // that asks for it; the flag stays until the read is answered DCW_FAULT)
  bit force_rd_fault[MaxW];

  // Ops in flight, one per walker
  bit fl_valid[MaxW];
  op_t fl_op[MaxW];
  u64_t fl_due[MaxW];
  // Walker-side rules after an outcome
  bit alias_pend[MaxW];
  u64_t alias_pa[MaxW];
  bit alias_syn[MaxW];
  bit wait_pend[MaxW];
  op_t wait_op[MaxW];
  u64_t wait_cycle[MaxW];
  bit wait_woke[MaxW];
  u64_t wait_wake_cycle[MaxW];
  u64_t fl_grant[MaxW];  // cycle the op in flight was taken
  bit pend_stale[MaxW];  // a generation advance came during the walk of the rules above
  u64_t last_gen;
  bit fault_pend[MaxW];
  u64_t fault_pa[MaxW];
  bit ready_q;
  bit wake_q;
  u64_t last_wake;

  // Results of this cycle for the testbench (walk tracking, coverage)
  bit ev_rsp[MaxW];
  op_t ev_op[MaxW];
  int unsigned ev_out[MaxW];
  u64_t ev_data[MaxW];

  int unsigned protocol_errors;
  int unsigned ops;
  int unsigned stall_cycles;
  int unsigned wakes;
  u64_t trace_from;
  u64_t trace_to;

  function new(tb_mmu_image image, tb_mmu_ref r, tb_mmu_ptgen g, int unsigned walkers, bit syn);
    img = image;
    ref_m = r;
    gen = g;
    n_walk = walkers;
    has_syn = syn;
    trace_from = 1;
    trace_to = 0;
    for (int unsigned w = 0; w < MaxW; w++) begin
      fl_valid[w] = 1'b0;
      alias_pend[w] = 1'b0;
      wait_pend[w] = 1'b0;
      fault_pend[w] = 1'b0;
      force_rd_fault[w] = 1'b0;
    end
    last_wake  = 0;
    last_gen   = 0;
    force_fail = 0;
    set_directed(0, 1'b1);
  endfunction

  // Settings of a random phase
  function void randomize_phase();
    mem_only    = ($urandom_range(99) < 8);
    ready_pct   = 40 + $urandom_range(60);
    retry_pct   = $urandom_range(12);
    changed_pct = 5 + $urandom_range(20);
    fail_pct    = 15 + $urandom_range(35);
    ad_miss_pct = 15 + $urandom_range(35);
    p_held      = 20 + $urandom_range(40);
    p_fill      = 5 + $urandom_range(15);
    p_wbb       = 5 + $urandom_range(10);
    p_alias     = has_syn ? 10 + $urandom_range(30) : 0;
    lat_max     = 2 + $urandom_range(4);
    fill_max    = 4 + $urandom_range(40);
    churn_pct   = $urandom_range(30);
    fixed_lat   = 0;
  endfunction

  // Settings of a directed trial: every line held in its own set (or memory only), fixed
  // latency, no retry, no random state change
  function void set_directed(int unsigned lat, bit memory);
    mem_only    = memory;
    ready_pct   = 100;
    retry_pct   = 0;
    changed_pct = 0;
    fail_pct    = 0;
    ad_miss_pct = 0;
    p_held      = 100;
    p_fill      = 0;
    p_wbb       = 0;
    p_alias     = 0;
    lat_max     = 2;
    fill_max    = 8;
    churn_pct   = 0;
    fixed_lat   = lat;
  endfunction

  // A new phase: the cache's contents are forgotten (walker-side rules stay)
  function void forget_lines();
    lst.delete();
    lsyn.delete();
    lerr.delete();
    lbeat.delete();
    ldue.delete();
    lines.delete();
    pend.delete();
  endfunction

  // A generation advance at cycle now: the walks in flight are stale and may end at their next
  // outcome, so the rules on their next offer no longer apply
  function void gen_advance(u64_t now);
    last_gen = now;
    for (int unsigned w = 0; w < MaxW; w++) pend_stale[w] = 1'b1;
  endfunction

  // Directed trials: put the line of pa into a state
  function void set_line(u64_t pa, int unsigned st, bit syn);
    u64_t l;
    l = pa >> 6;
    if (!lst.exists(l)) lines.push_back(l);
    lst[l]  = st;
    lsyn[l] = syn;
  endfunction

  function bit idle();
    for (int unsigned w = 0; w < n_walk; w++) if (fl_valid[w]) return 1'b0;
    return 1'b1;
  endfunction

  // Start a fill of line l at cycle now (with a bus error when err)
  function void start_fill(u64_t l, u64_t now, bit err, bit syn);
    lst[l]   = LFill;
    lerr[l]  = err;
    lsyn[l]  = syn;
    ldue[l]  = now + 2 + 64'($urandom_range(fill_max - 2));
    lbeat[l] = now + 1 + 64'($urandom_range(int'(ldue[l] - now) - 1));
    pend.push_back(l);
  endfunction

  // A fill of another requester (a demand miss, a prefetch) ends with a bus error: a third as
  // often as the fills of updates
  function bit fill_fails();
    return $urandom_range(299) < fail_pct;
  endfunction

  // Line l is in a fill of another requester that ends with a bus error, its beat arrived
  function void fail_fill(u64_t l, u64_t now, bit syn);
    if (!lst.exists(l)) lines.push_back(l);
    lst[l]   = LFill;
    lerr[l]  = 1'b1;
    lsyn[l]  = syn;
    ldue[l]  = now + 2 + 64'($urandom_range(fill_max - 2));
    lbeat[l] = now;
    pend.push_back(l);
  endfunction

  function void start_wbb(u64_t l, u64_t now);
    lst[l]  = LWbb;
    ldue[l] = now + 2 + 64'($urandom_range(fill_max - 2));
    pend.push_back(l);
  endfunction

  // State of line l, drawn at its first use in the phase. A line with a bus-error range of the
  // image never holds data: it is absent or in a fill whose beat has the error.
  function int unsigned state(u64_t l, u64_t now, bit req_syn);
    int unsigned p;
    bit err;
    if (lst.exists(l)) return lst[l];
    lines.push_back(l);
    err = img.bus_err(l << 6);
    p = $urandom_range(99);
    lsyn[l] = req_syn;
    if (mem_only) lst[l] = LAbsent;
    else if (err) begin
      if (p < 50) start_fill(l, now, 1'b1, req_syn);
      else lst[l] = LAbsent;
    end else if (p < p_held) begin
      lst[l] = LHeld;
      if ($urandom_range(99) < p_alias) lsyn[l] = !req_syn;
    end else if (p < p_held + p_fill) start_fill(l, now, fill_fails(), req_syn);
    else if (p < p_held + p_fill + p_wbb) start_wbb(l, now);
    else lst[l] = LAbsent;
    return lst[l];
  endfunction

  // End the MSHRs and write-backs due at cycle now; random state changes; the wake-up
  function bit advance(u64_t now);
    bit wake;
    wake = 1'b0;
    for (int i = int'(pend.size()) - 1; i >= 0; i--) begin
      u64_t l;
      l = pend[i];
      if (lst[l] != LFill && lst[l] != LWbb) pend.delete(i);
      else if (ldue[l] <= now) begin
        wake = 1'b1;
        if (lst[l] == LWbb) lst[l] = LAbsent;
        else lst[l] = lerr[l] ? LFailed : LHeld;
        pend.delete(i);
      end
    end
    if (!mem_only && lines.size() > 0 && $urandom_range(99) < churn_pct) begin
      u64_t l;
      l = lines[$urandom_range(lines.size()-1)];
      case (lst[l])
        LHeld: begin
          if ($urandom_range(1) == 0) lst[l] = LAbsent;
          else start_wbb(l, now);
        end
        LAbsent: begin
          if (img.bus_err(l << 6)) start_fill(l, now, 1'b1, 1'($urandom()));
          else if ($urandom_range(1) == 0) start_fill(l, now, fill_fails(), 1'($urandom()));
          else begin
            lst[l]  = LHeld;
            lsyn[l] = 1'($urandom());
          end
        end
        default: ;
      endcase
    end
    if ($urandom_range(99) < 2) wake = 1'b1;  // an MSHR of another line freed
    return wake;
  endfunction

  // The result of op o at cycle now (the cache's M3 or, for a written update, its bank write)
  function int unsigned outcome(op_t o, u64_t now, output u64_t data);
    u64_t l;
    int unsigned st;
    u64_t cur;
    l = o.paddr >> 6;
    data = {$urandom(), $urandom()};
    cur = img.read(o.paddr);
    if (mem_only && o.kind == DcOpRd) return OMEM;
    st = state(l, now, o.syn);
    if ($urandom_range(99) < retry_pct) return ORETRY;
    if (o.kind == DcOpRd) begin
      case (st)
        LHeld: begin
          if (has_syn && lsyn[l] != o.syn) return OALIAS;
          data = cur;
          return ODATA;
        end
        LFill: begin
          if (now < lbeat[l]) return OWAIT;
          if (lerr[l]) return OFAULT;
          data = cur;
          return ODATA;
        end
        LWbb: return OWAIT;
        default: return OMEM;  // absent, or the failed fill's MSHR was freed
      endcase
    end
    // A/D update: an AMO to the PTE's word, allocating
    if (st == LHeld && $urandom_range(99) < ad_miss_pct) begin
      lst[l] = LAbsent;
      st = LAbsent;
    end
    case (st)
      LHeld: begin
        if (has_syn && lsyn[l] != o.syn) begin
          start_fill(l, now, 1'b0, o.syn);  // the alias copy is evicted, the line fetched
          return OWAIT;
        end
        if (cur == o.pte && $urandom_range(99) < changed_pct) begin
          cur = rewrite(o.paddr, now);
        end
        if (cur != o.pte) begin
          data = cur;
          return OCHANGED;
        end
        data = o.pte | (64'd1 << PteA) | (o.set_d ? (64'd1 << PteD) : 64'd0);
        img.write(o.paddr, data, now, 1'b1);
        return ODONE;
      end
      LFailed: begin
        lst[l] = LAbsent;
        return OFAULT;
      end
      LAbsent: begin
        bit err;
        err = img.bus_err(o.paddr) || force_fail > 0 || ($urandom_range(99) < fail_pct);
        start_fill(l, now, err, o.syn);
        if (force_fail > 0) force_fail--;
        return OWAIT;
      end
      default: return OWAIT;  // an MSHR or the write-back buffer holds the line
    endcase
  endfunction

  // A store of this hart changes the PTE at pa: the RSW bits, or a new random value of its slot
  // (a global root slot in every root)
  function u64_t rewrite(u64_t pa, u64_t now);
    u64_t v;
    u64_t slot;
    int   idx;
    v   = img.read(pa) ^ (64'd1 << (8 + $urandom_range(1)));
    idx = -1;
    foreach (gen.slot_pa[i]) if (gen.slot_pa[i] == pa) idx = i;
    if (idx >= 0 && $urandom_range(99) < 40)
      v = gen.slot_value(gen.slot_lvl[idx], gen.slot_glob[idx]);
    if (idx >= 0 && gen.slot_lvl[idx] == 2 && gen.slot_glob[idx]) begin
      slot = (pa & 64'hFFF) >> 3;
      for (int unsigned a = 0; a < gen.NAsid; a++)
      img.write(gen.root[a] * PageBytes + slot * PteBytes, v, now);
    end else img.write(pa, v, now);
    return v;
  endfunction

  // Inputs of cycle now: ready, the results due, the wake-up
  function void drive(u64_t now, output bit ready, output bit rsp_valid[MaxW],
                      output int unsigned rsp_out[MaxW], output u64_t rsp_data[MaxW],
                      output bit wake);
    ready   = ($urandom_range(99) < ready_pct);
    ready_q = ready;
    for (int unsigned w = 0; w < MaxW; w++) begin
      rsp_valid[w] = 1'b0;
      rsp_out[w] = $urandom_range(DcOutN - 1);
      rsp_data[w] = {$urandom(), $urandom()};
      ev_rsp[w] = 1'b0;
      if (fl_valid[w] && fl_due[w] == now) begin
        u64_t d;
        int unsigned o;
        if (force_rd_fault[w] && !mem_only && fl_op[w].kind == DcOpRd)
          fail_fill(fl_op[w].paddr >> 6, now, fl_op[w].syn);
        o = outcome(fl_op[w], now, d);
        if (o == OFAULT && fl_op[w].kind == DcOpRd) force_rd_fault[w] = 1'b0;
        fl_valid[w] = 1'b0;
        rsp_valid[w] = 1'b1;
        rsp_out[w] = o;
        rsp_data[w] = d;
        ev_rsp[w] = 1'b1;
        ev_op[w] = fl_op[w];
        ev_out[w] = o;
        ev_data[w] = d;
        // A walk stale at its outcome goes to its answer (nothing): the next op may be of a new
        // walk. The walk began before the op; one that began more than StaleWin cycles before
        // it is taken as current.
        pend_stale[w] = (last_gen + StaleWin >= fl_grant[w]);
        if (o == OFAULT && !img.bus_err(fl_op[w].paddr)) ref_m.inject(fl_op[w].paddr, now);
        if (o == OALIAS) begin
          alias_pend[w] = 1'b1;
          alias_pa[w]   = fl_op[w].paddr;
          alias_syn[w]  = fl_op[w].syn;
        end
        if (o == OWAIT) begin
          wait_pend[w] = 1'b1;
          wait_op[w] = fl_op[w];
          wait_cycle[w] = now;
          wait_woke[w] = 1'b0;
        end
        if (o == OFAULT && fl_op[w].kind == DcOpAd) begin
          fault_pend[w] = 1'b1;
          fault_pa[w]   = fl_op[w].paddr;
        end
        if (now >= trace_from && now <= trace_to)
          $display(
              "%0d: D-cache walker %0d %s %014h syn %0d: %s %016h",
              now,
              w,
              fl_op[w].kind == DcOpAd ? "update" : "read",
              fl_op[w].paddr,
              fl_op[w].syn,
              dc_out_name(
                  o
              ),
              d
          );
      end
    end
    wake   = advance(now);
    wake_q = wake;
    for (int unsigned w = 0; w < MaxW; w++) begin
      if (wake && wait_pend[w] && !wait_woke[w]) begin
        wait_woke[w] = 1'b1;
        wait_wake_cycle[w] = now;
      end
    end
    if (wake) begin
      last_wake = now;
      wakes++;
    end
  endfunction

  function bit same_op(op_t a, op_t b);
    return a.kind == b.kind && a.paddr == b.paddr && (a.kind == DcOpRd || a.pte == b.pte);
  endfunction

  function void error(u64_t now, int unsigned w, string s);
    protocol_errors++;
    if (protocol_errors <= 20) $display("%0d: ERROR D-cache port, walker %0d: %s", now, w, s);
  endfunction

  // Outputs of cycle now: the offer; returns whether an op was taken (granted)
  function bit sample (u64_t now, bit valid, op_t o);
    int unsigned w;
    if (!valid) return 1'b0;
    w = o.id;
    if (w >= n_walk) begin
      error(now, w, "op from a walker that does not exist");
      return 1'b0;
    end
    if (wait_pend[w] && wait_woke[w] && wait_wake_cycle[w] < now) wait_pend[w] = 1'b0;
    if (wait_pend[w] && !pend_stale[w] && same_op(o, wait_op[w])) begin
      error(now, w, $sformatf("%014h offered again after DCW_WAIT before a wake-up", o.paddr));
      wait_pend[w] = 1'b0;
    end
    if (alias_pend[w] && !pend_stale[w] && o.kind == DcOpRd && o.paddr == alias_pa[w] &&
        o.syn == alias_syn[w])
      error(now, w, $sformatf("%014h offered with the same syn after DCW_ALIAS", o.paddr));
    if (fault_pend[w] && o.kind == DcOpAd && o.paddr == fault_pa[w]) begin
      error(now, w, $sformatf(
            "update of %014h offered again after DCW_FAULT %s",
            o.paddr,
            "(the walk must end in an access fault)"
            ));
      fault_pend[w] = 1'b0;
    end
    if (!ready_q) begin
      stall_cycles++;
      return 1'b0;
    end
    alias_pend[w] = 1'b0;
    fault_pend[w] = 1'b0;
    wait_pend[w]  = 1'b0;
    if (fl_valid[w]) error(now, w, "op while one is in flight");
    if (o.paddr[2:0] != 0) error(now, w, $sformatf("%014h not 8-byte aligned", o.paddr));
    ops++;
    fl_valid[w] = 1'b1;
    fl_op[w] = o;
    fl_grant[w] = now;
    if (fixed_lat > 0) fl_due[w] = now + 64'(fixed_lat);
    else if ($urandom_range(99) < 60) fl_due[w] = now + 2;
    else fl_due[w] = now + 1 + 64'($urandom_range(lat_max - 1));
    if (o.kind == DcOpAd && fixed_lat == 0) fl_due[w] = fl_due[w] + 64'($urandom_range(4));
    return 1'b1;
  endfunction

endclass
