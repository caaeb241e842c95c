// wk_bpu_model_l2btb: reference model of the L2-BTB: the four way RAMs (valid, partial tag,
// data), the per-set tree pseudo-LRU (a hit compared in P4, then the write of the cycle, make
// their way the most recent; a victim without a hint takes its set's pseudo-LRU way when the
// write uses the port), the four-entry write queue and the initialization sweep, with the port
// priority of the prediction-unit section (sweep, write queue full, P2 demand lookup, oldest
// queued write). The sweep leaves every word invalid; the model starts from that result and
// counts the sweep cycles for the port priority.
class wk_bpu_model_l2btb;
  tb_l2_word_t mem[L2Sets][L2Ways];
  bit plru[L2Sets][L2Ways];
  bit wr_done;  // a write used the port in this cycle (for its pseudo-LRU touch)
  int unsigned wr_wait;  // cycles the queue head has waited (saturates at PortWait)
  int unsigned wr_set;
  int unsigned wr_way;
  tb_l2_write_t wq[$];
  int unsigned sweep_left;
  bit sweeping;  // the sweep used the port in the current cycle

  // Event counts
  int unsigned n_lookups;
  int unsigned n_lookups_lost;  // P2 lookup not made because the queue was full
  int unsigned n_writes;
  int unsigned n_queued;
  int unsigned n_dropped;
  int unsigned n_queue_full;

  function new();
    reset();
  endfunction

  function void reset();
    sweep_left = L2Sets;
    sweeping = 0;
    wr_done = 0;
    wr_wait = 0;
    for (int s = 0; s < L2Sets; s++) begin
      for (int n = 0; n < L2Ways; n++) plru[s][n] = 0;
    end
    wq.delete();
    for (int s = 0; s < L2Sets; s++) begin
      for (int w = 0; w < L2Ways; w++) mem[s][w] = '0;
    end
  endfunction

  // Tree pseudo-LRU of the specification: node n (root 0, children 2n+1 and 2n+2) is 0 when its
  // least recently used half is the lower-numbered one; the victim follows those halves, a
  // touch points every node on the way's path at the other half.
  function int unsigned plru_victim(int unsigned set);
    int unsigned node = 0;
    int unsigned way = 0;
    for (int unsigned span = L2Ways; span > 1; span = span / 2) begin
      way  = way * 2 + int'(plru[set][node]);
      node = 2 * node + 1 + int'(plru[set][node]);
    end
    return way;
  endfunction

  function void plru_touch(int unsigned set, int unsigned way);
    int unsigned node = 0;
    for (int unsigned bitpos = $clog2(L2Ways); bitpos > 0; bitpos--) begin
      bit b;
      b = way[bitpos-1];
      plru[set][node] = !b;
      node = 2 * node + 1 + int'(b);
    end
  endfunction

  function void write(tb_l2_write_t wr);
    if (wr.way == 8'hFF) wr.way = 8'(plru_victim(wr.set));
    wr_done = 1;
    wr_set = wr.set;
    wr_way = wr.way;
    mem[wr.set][wr.way] = wr.word;
    if (tb_trace)
      $display(
          "TRACE %0d L2 write set %0d way %0d ptag %h %s off%0d %h",
          tb_cycle,
          wr.set,
          wr.way,
          wr.word.ptag,
          wr.word.data.br_type.name(),
          wr.word.data.br_off,
          {
            wr.word.data.target, 1'b0
          }
      );
    n_writes++;
  endfunction

  // One cycle of the RAM port. Returns 1 when the P2 lookup is made, with the set in rd.
  // Port priority of the specification: sweep, a full write queue, a queue head that has
  // waited PortWait cycles, the P2 lookup, then the oldest write (no prefetcher here). The
  // head's wait restarts with every write and while the queue is empty.
  function bit port(bit p2_req, int unsigned p2_set, output tb_l2_set_t rd);
    bit head_valid;
    bit made;
    rd = '0;
    wr_done = 0;
    made = 0;
    head_valid = (wq.size() > 0);
    sweeping = (sweep_left > 0);
    if (sweeping) begin
      sweep_left--;
    end else if (wq.size() == L2QueueDepth) begin
      write(wq.pop_front());
      n_queue_full++;
      if (p2_req) n_lookups_lost++;
    end else if (head_valid && wr_wait == PortWait) begin
      write(wq.pop_front());
      if (p2_req) n_lookups_lost++;
    end else if (p2_req) begin
      for (int w = 0; w < L2Ways; w++) rd[w] = mem[p2_set][w];
      if (tb_trace) $display("TRACE %0d L2 lookup set %0d", tb_cycle, p2_set);
      n_lookups++;
      made = 1;
    end else if (head_valid) begin
      write(wq.pop_front());
    end
    if (wr_done || !head_valid) wr_wait = 0;
    else if (wr_wait < PortWait) wr_wait++;
    return made;
  endfunction

  // A victim from the U stage, queued at the end of the cycle (after the port's operation).
  function void push_victim(logic [63:0] v, wk_bpu_btb_data_t d, bit hint_valid,
                            int unsigned hint_way);
    tb_l2_write_t wr;
    if (sweeping && wq.size() == L2QueueDepth) begin
      n_dropped++;
      return;
    end
    wr.set = 16'(tb_index(v, L2SetW));
    if (hint_valid) begin
      wr.way = 8'(hint_way);
    end else begin
      wr.way = 8'hFF;  // chosen from the set's pseudo-LRU when the write uses the port
    end
    wr.word.valid = 1'b1;
    wr.word.ptag  = tb_ptag(v);
    wr.word.data  = d;
    wq.push_back(wr);
    if (tb_trace)
      $display(
          "TRACE %0d L2 queue victim %h set %0d way %0d (hint %0d)",
          tb_cycle,
          v,
          wr.set,
          wr.way,
          hint_valid
      );
    n_queued++;
  endfunction
  // The pseudo-LRU touches of a cycle, after its port operation: the hit compared in P4, then
  // the write.
  function void touch(bit p4_hit, int unsigned p4_set, int unsigned p4_way);
    if (p4_hit) plru_touch(p4_set, p4_way);
    if (wr_done) plru_touch(wr_set, wr_way);
  endfunction
endclass
