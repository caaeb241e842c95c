// wk_bpu_model_l2btb: reference model of the L2-BTB: the four way RAMs (valid, partial tag,
// data), the global round-robin way pointer, the four-entry write queue and the initialization
// sweep, with the port priority of the prediction-unit section (sweep, write queue full, P2
// demand lookup, oldest queued write). The sweep leaves every word invalid; the model starts
// from that result and counts the sweep cycles for the port priority.
class wk_bpu_model_l2btb;
  tb_l2_word_t  mem                                                              [L2Sets] [L2Ways];
  int unsigned  rr;
  tb_l2_write_t wq                                                               [     $];
  int unsigned  sweep_left;
  bit           sweeping;  // the sweep used the port in the current cycle

  // Event counts
  int unsigned  n_lookups;
  int unsigned  n_lookups_lost;  // P2 lookup not made because the queue was full
  int unsigned  n_writes;
  int unsigned  n_queued;
  int unsigned  n_dropped;
  int unsigned  n_queue_full;

  function new();
    reset();
  endfunction

  function void reset();
    sweep_left = L2Sets;
    sweeping = 0;
    rr = 0;
    wq.delete();
    for (int s = 0; s < L2Sets; s++) begin
      for (int w = 0; w < L2Ways; w++) mem[s][w] = '0;
    end
  endfunction

  function void write(tb_l2_write_t wr);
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
  function bit port(bit p2_req, int unsigned p2_set, output tb_l2_set_t rd);
    rd = '0;
    sweeping = (sweep_left > 0);
    if (sweeping) begin
      sweep_left--;
      return 0;
    end
    if (wq.size() == L2QueueDepth) begin
      write(wq.pop_front());
      n_queue_full++;
      if (p2_req) n_lookups_lost++;
      return 0;
    end
    if (p2_req) begin
      for (int w = 0; w < L2Ways; w++) rd[w] = mem[p2_set][w];
      if (tb_trace) $display("TRACE %0d L2 lookup set %0d", tb_cycle, p2_set);
      n_lookups++;
      return 1;
    end
    if (wq.size() > 0) write(wq.pop_front());
    return 0;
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
      wr.way = 8'(rr);
      rr = (rr + 1) % L2Ways;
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
endclass
