// wk_ren_dis_model: the dispatch rule, from the specification.
// Holds the undispatched ops of the group in the rename output register and the serialize
// wait; gives the number of ops that dispatch in a cycle for the counts offered.
class wk_ren_dis_model;
  wk_ren_op pending[$];  // undispatched ops of the current group, oldest first
  bit ser_wait;  // a serialize op went; nothing goes until the ROB is empty

  function new();
    reset();
  endfunction

  function void reset();
    pending.delete();
    ser_wait = 1'b0;
  endfunction

  function int unsigned expect_count(
      bit kill, int unsigned rob_free, bit rob_empty, int unsigned free_int, int unsigned free_mem,
      int unsigned free_fp, int unsigned free_lq, int unsigned free_sq);
    int unsigned n = 0;
    int unsigned n_int = 0;
    int unsigned n_mem = 0;
    int unsigned n_fp = 0;
    int unsigned n_lq = 0;
    int unsigned n_sq = 0;
    if (kill || (ser_wait && !rob_empty)) return 0;
    foreach (pending[k]) begin
      wk_uop_t u = pending[k].uop;
      if (u.serialize && (k != 0 || !rob_empty)) break;
      if (k != 0 && pending[0].uop.serialize) break;
      n_int += (u.iq == IQ_INT);
      n_mem += (u.iq == IQ_MEM);
      n_fp += (u.iq == IQ_FP);
      n_lq += pending[k].takes_lq;
      n_sq += pending[k].takes_sq;
      if (k + 1 > rob_free || n_int > free_int || n_mem > free_mem || n_fp > free_fp ||
          n_lq > free_lq || n_sq > free_sq) begin
        break;
      end
      n++;
    end
    return n;
  endfunction

  // At the edge: n ops went (after expect_count with the same inputs)
  function void advance(int unsigned n, bit flush, bit rob_empty);
    bit went_serialize = 1'b0;
    for (int unsigned k = 0; k < n; k++) begin
      if (pending[0].uop.serialize) went_serialize = 1'b1;
      void'(pending.pop_front());
    end
    if (flush) ser_wait = 1'b0;
    else if (went_serialize) ser_wait = 1'b1;
    else if (rob_empty) ser_wait = 1'b0;
  endfunction
endclass
