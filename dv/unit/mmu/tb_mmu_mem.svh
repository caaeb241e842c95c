// tb_mmu_mem: memory agent of the walkers' PTE read ports (mmu_biu_walk_*, valid/ready
// request, one response per read with no ready). Each port has random backpressure (ready
// low with probability 100 - ready_pct in any cycle, independent of valid) and answers each
// read after a random latency (lat_min to lat_max cycles, one read in twenty up to lat_long),
// so the answers of the two walkers come back out of order. A hold (hold_armed) answers the
// next read of the word hold_pa hold_cycles after it is accepted, on whichever port, and
// records when it was accepted and answered. The read returns the word of the
// memory image at the cycle the read is accepted; an address in an error range of the image is
// answered with err set (SLVERR/DECERR). A second read on a port before the first is answered
// is a protocol error. It also follows the walks on each port from the tables' levels: a walk is
// a run of reads that descend one level after each pointer; its first read in a last-level
// table is a walk-cache hit; PTE reads the D-cache answers (dc_read) are part of the walks.
// Its counts give the walk-latency figures.
class tb_mmu_mem;

  localparam int unsigned MaxPorts = 2;

  tb_mmu_image img;
  int unsigned n_port;
  int unsigned ready_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned lat_long;
  int table_level[u64_t];  // level of each table page (PPN)

  // Outstanding read per port
  bit out_valid[MaxPorts];
  u64_t out_due[MaxPorts];
  u64_t out_data[MaxPorts];
  bit out_err[MaxPorts];
  u64_t out_addr[MaxPorts];
  u64_t out_acc[MaxPorts];  // cycle accepted
  bit ready_q[MaxPorts];
  u64_t valid_since[MaxPorts];
  bit valid_seen[MaxPorts];

  // Hold of one read (directed trials): the next read of hold_pa is answered hold_cycles after
  // its acceptance
  bit hold_armed;
  u64_t hold_pa;
  u64_t hold_cycles;
  bit hold_taken;  // the held read was accepted ...
  u64_t hold_acc;  // ... in this cycle
  int unsigned hold_port;  // ... on this port
  bit hold_answered;  // and answered ...
  u64_t hold_ans;  // ... in this cycle

  // Walk tracking per port
  bit walk_active[MaxPorts];
  int walk_expect[MaxPorts];
  u64_t walk_start[MaxPorts];
  int unsigned walk_reads[MaxPorts];
  u64_t walk_last_pa[MaxPorts];
  bit walk_wc[MaxPorts];  // the walk started in a last-level table (walk-cache hit)
  bit walk_dropped[MaxPorts];  // a generation advance came during the walk (not in the figures)
  int unsigned done_reads[MaxPorts];  // reads of the walk that ended this cycle
  bit done_wc[MaxPorts];

  // Statistics and events for coverage
  u64_t trace_from;  // reads accepted in [trace_from, trace_to] are printed
  u64_t trace_to;
  int unsigned protocol_errors;
  int unsigned reads;
  int unsigned dc_reads;  // PTE reads answered by the D-cache
  int unsigned err_rsps;
  int unsigned walks_done;
  int unsigned walk_cycles;
  int unsigned walk_levels;
  int unsigned mem_wait_cycles;  // request to response, summed over reads
  int unsigned wc_hit_walks;
  int unsigned ooo_rsps;
  int unsigned both_busy_cycles;
  int unsigned stall_cycles;  // valid low ready
  bit ev_walk_end[MaxPorts];  // a walk ended this cycle (for coverage)
  bit ev_wc_hit[MaxPorts];
  int unsigned walk_wait[MaxPorts];  // memory cycles of the walk in progress

  function new(tb_mmu_image image, int unsigned ports);
    img = image;
    n_port = ports;
    ready_pct = 80;
    lat_min = 1;
    lat_max = 8;
    lat_long = 40;
    trace_from = 1;
    trace_to = 0;
    hold_armed = 0;
    hold_taken = 0;
    hold_answered = 0;
    for (int unsigned w = 0; w < MaxPorts; w++) begin
      out_valid[w] = 0;
      walk_active[w] = 0;
      valid_seen[w] = 0;
      ready_q[w] = 0;
    end
  endfunction

  // A generation advance: the walks in progress are stale and left out of the figures
  function void drop_walks();
    for (int unsigned w = 0; w < n_port; w++) if (walk_active[w]) walk_dropped[w] = 1'b1;
  endfunction

  function bit idle();
    for (int unsigned w = 0; w < n_port; w++) if (out_valid[w]) return 1'b0;
    return 1'b1;
  endfunction

  // Inputs of the cycle now: ready and the responses due
  function void drive(u64_t now, output bit ready[MaxPorts], output bit rvalid[MaxPorts],
                      output u64_t rdata[MaxPorts], output bit rerr[MaxPorts]);
    for (int unsigned w = 0; w < MaxPorts; w++) begin
      ready[w] = (w < n_port) && ($urandom_range(99) < ready_pct);
      ready_q[w] = ready[w];
      rvalid[w] = 1'b0;
      rdata[w] = {$urandom(), $urandom()};  // no meaning without valid
      rerr[w] = 1'b0;
      ev_walk_end[w] = 1'b0;
      ev_wc_hit[w] = 1'b0;
      if (out_valid[w] && out_due[w] == now) begin
        rvalid[w] = 1'b1;
        rdata[w] = out_data[w];
        rerr[w] = out_err[w];
        out_valid[w] = 1'b0;
        if (hold_taken && !hold_answered && w == hold_port && out_acc[w] == hold_acc) begin
          hold_answered = 1'b1;
          hold_ans = now;
        end
        for (int unsigned o = 0; o < n_port; o++)
        if (o != w && out_valid[o] && out_acc[o] < out_acc[w]) ooo_rsps++;
        respond(w, now);
      end
    end
    if (n_port > 1 && walk_active[0] && walk_active[1]) both_busy_cycles++;
  endfunction

  // Follow the walk on port w when its read is answered
  function void respond(int unsigned w, u64_t now);
    int   lvl;
    why_e why;
    lvl = walk_expect[w];
    if (!out_err[w] && lvl > 0 && tb_mmu_ref::classify(out_data[w], lvl, why) == 1) begin
      walk_expect[w] = lvl - 1;
      return;
    end
    end_walk(w, now);
  endfunction

  function void end_walk(int unsigned w, u64_t now);
    if (!walk_active[w]) return;
    walk_active[w] = 1'b0;
    ev_walk_end[w] = 1'b1;
    if (walk_dropped[w]) return;
    walks_done++;
    walk_cycles += int'(now - walk_start[w]) + 1;
    walk_levels += walk_reads[w];
    mem_wait_cycles += walk_wait[w];
    done_reads[w] = walk_reads[w];
    done_wc[w] = walk_wc[w];
  endfunction

  // A PTE read the D-cache answered in cycle now (DCW_DATA, or DCW_FAULT as a bus error): the
  // walk on port w follows it as a memory read accepted and answered in that cycle
  function void dc_read(int unsigned w, u64_t now, u64_t paddr, u64_t data, bit err);
    int lvl;
    dc_reads++;
    lvl = table_level.exists(paddr >> 12) ? table_level[paddr>>12] : -1;
    if (!walk_active[w] || lvl != walk_expect[w]) begin
      end_walk(w, now);
      walk_active[w] = 1'b1;
      walk_start[w] = now;
      walk_reads[w] = 0;
      walk_wait[w] = 0;
      walk_wc[w] = (lvl == 0);
      walk_dropped[w] = (lvl != 2 && lvl != 0);
      if (lvl == 0) begin
        wc_hit_walks++;
        ev_wc_hit[w] = 1'b1;
      end
    end
    walk_expect[w] = lvl;
    walk_reads[w]++;
    walk_last_pa[w] = paddr;
    out_data[w] = data;
    out_err[w] = err;
    respond(w, now);
  endfunction

  // Outputs of the cycle now: the read request of each port
  function void sample (u64_t now, int unsigned w, bit valid, u64_t paddr);
    int lvl;
    int unsigned walk_wait_now;
    if (!valid) begin
      valid_seen[w] = 1'b0;
      return;
    end
    if (!valid_seen[w]) begin
      valid_seen[w]  = 1'b1;
      valid_since[w] = now;
    end
    if (!ready_q[w]) begin
      stall_cycles++;
      return;
    end
    valid_seen[w] = 1'b0;
    if (out_valid[w]) begin
      protocol_errors++;
      $display("%0d: ERROR walker %0d: PTE read %014h while a read is outstanding", now, w, paddr);
    end
    if (paddr[2:0] != 0) begin
      protocol_errors++;
      $display("%0d: ERROR walker %0d: PTE read %014h not 8-byte aligned", now, w, paddr);
    end
    reads++;
    out_valid[w] = 1'b1;
    out_acc[w]   = now;
    out_addr[w]  = paddr;
    out_data[w]  = img.read(paddr);
    out_err[w]   = img.bus_err(paddr);
    if (out_err[w]) err_rsps++;
    if (now >= trace_from && now <= trace_to)
      $display(
          "%0d: walker %0d reads %014h = %016h%s",
          now,
          w,
          paddr,
          out_data[w],
          out_err[w] ? " (bus error)" : ""
      );
    out_due[w] = now + lat_min + 64'($urandom_range(lat_max - lat_min));
    if ($urandom_range(19) == 0)
      out_due[w] = now + lat_min + 64'($urandom_range(lat_long - lat_min));
    if (hold_armed && paddr == hold_pa) begin
      out_due[w] = now + hold_cycles;
      hold_armed = 1'b0;
      hold_taken = 1'b1;
      hold_acc = now;
      hold_port = w;
      hold_answered = 1'b0;
    end
    walk_wait_now = int'(out_due[w] - valid_since[w]);
    // A new walk starts unless this read is the next level of the walk in progress
    lvl = table_level.exists(paddr >> 12) ? table_level[paddr>>12] : -1;
    if (!walk_active[w] || lvl != walk_expect[w]) begin
      end_walk(w, now);
      walk_active[w] = 1'b1;
      walk_start[w] = valid_since[w];
      walk_reads[w] = 0;
      walk_wait[w] = 0;
      walk_wc[w] = (lvl == 0);
      // A walk starts at level 2, or at level 0 from the walk cache; any other start is the
      // rest of a walk that a generation advance made stale
      walk_dropped[w] = (lvl != 2 && lvl != 0);
      if (lvl == 0) begin
        wc_hit_walks++;
        ev_wc_hit[w] = 1'b1;
      end
    end
    walk_expect[w] = lvl;
    walk_reads[w]++;
    walk_wait[w] += walk_wait_now;
    walk_last_pa[w] = paddr;
  endfunction

endclass
