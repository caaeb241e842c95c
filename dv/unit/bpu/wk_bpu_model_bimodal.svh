// wk_bpu_model_bimodal: reference model of the bimodal table: 2-bit counters reset to weakly not
// taken, read in P1, written with the trained value at the end of the cycle after the training
// message was accepted.
class wk_bpu_model_bimodal;
  logic        [1:0] ctr        [BimEntries];
  bit                pend_valid;
  int unsigned       pend_idx;
  logic        [1:0] pend_val;
  int unsigned       n_writes;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (ctr[i]) ctr[i] = 2'b01;
    pend_valid = 0;
  endfunction

  function logic [1:0] read(logic [63:0] pc);
    return ctr[tb_index(pc, BimW)];
  endfunction

  // End of a cycle: the write accepted the cycle before lands; a new one is registered.
  function void clock(bit new_valid, logic [63:0] pc, logic [1:0] old_ctr, bit taken);
    if (pend_valid) begin
      ctr[pend_idx] = pend_val;
      n_writes++;
    end
    pend_valid = new_valid;
    if (new_valid) begin
      pend_idx = tb_index(pc, BimW);
      if (taken) pend_val = (old_ctr == 2'b11) ? 2'b11 : old_ctr + 2'b01;
      else pend_val = (old_ctr == 2'b00) ? 2'b00 : old_ctr - 2'b01;
    end
  endfunction
endclass
