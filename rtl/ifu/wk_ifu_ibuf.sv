// wk_ifu_ibuf: instruction buffer of the fetch unit, a ring of IBUF_ENTRIES aligned and
// expanded instructions in flops. Write: up to MAX_SLOTS in order at the tail (F3). Read: the
// decode group is the head's DECODE_W entries, combinational from the registers; the group
// moves when dec_ready_i. free_o is registered and does not count this cycle's read. A flush
// or mispredict empties the buffer; a squash removes the entries of the dropped blocks (a
// suffix) and their slots from the group of that cycle.
module wk_ifu_ibuf
  import wk_pkg::*;
  import wk_ifu_pkg::*;
#(
    parameter int unsigned IBUF_ENTRIES = wk_cfg_pkg::IBUF_ENTRIES,
    parameter int unsigned DECODE_W = wk_cfg_pkg::DECODE_W,
    localparam int unsigned CountW = $clog2(IBUF_ENTRIES + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Write (F3)
    input  logic                           wr_valid_i,
    input  wk_ifu_cnt_t                    wr_count_i,
    input  wk_fetch_insn_t [MAX_SLOTS-1:0] wr_slot_i,
    output logic           [   CountW-1:0] free_o,
    // Decode group
    output logic           [ DECODE_W-1:0] dec_valid_o,
    output wk_fetch_insn_t [ DECODE_W-1:0] dec_insn_o,
    input  logic                           dec_ready_i,
    // Kills
    input  logic                           kill_all_i,
    input  logic                           squash_valid_i,
    input  logic           [  FTQ_IDX_W:0] squash_dist_i,
    input  wk_ftq_idx_t                    ftq_next_i,
    output logic                           busy_o
);

  localparam int unsigned IdxW = $clog2(IBUF_ENTRIES);
  typedef logic [IdxW-1:0] idx_t;
  typedef logic [CountW-1:0] count_t;

  wk_fetch_insn_t [IBUF_ENTRIES-1:0] entry_q;
  idx_t head_q;
  count_t count_q;

  // Position k from the head, wrapping at IBUF_ENTRIES (no modulo on signals).
  function automatic idx_t wrap_add(idx_t base, logic [IdxW:0] k);
    logic [IdxW:0] sum;
    sum = {1'b0, base} + k;
    if (sum >= (IdxW + 1)'(IBUF_ENTRIES)) sum = sum - (IdxW + 1)'(IBUF_ENTRIES);
    return sum[IdxW-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Squash: entries kept from the head
  // ---------------------------------------------------------------------------------------
  logic [IBUF_ENTRIES-1:0] drop_pos;  // by position from the head
  count_t keep;
  always_comb begin
    keep = '0;
    for (int k = 0; k < IBUF_ENTRIES; k++) begin
      drop_pos[k] = squash_valid_i &&
          (ftq_dist(ftq_next_i, entry_q[wrap_add(head_q, (IdxW+1)'(k))].ftq_idx) <= squash_dist_i);
      if ((count_t'(k) < count_q) && !drop_pos[k]) keep = count_t'(k + 1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decode group
  // ---------------------------------------------------------------------------------------
  count_t pop;
  always_comb begin
    pop = '0;
    for (int k = 0; k < DECODE_W; k++) begin
      dec_insn_o[k]  = entry_q[wrap_add(head_q, (IdxW+1)'(k))];
      dec_valid_o[k] = (count_t'(k) < count_q) && !kill_all_i && !drop_pos[k];
      if (dec_valid_o[k] && dec_ready_i) pop = count_t'(k + 1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------------------
  // tail_q is always wrap_add(head_q, count_q). It is kept as a register so that the write
  // selects below come from registered state only and do not wait for head + count or for the
  // squash (keep). A squash can only drop a suffix of the buffer, and its new tail is
  // head + keep; keep + wr_n never passes IBUF_ENTRIES (the write fits in free_o).
  count_t wr_n;
  idx_t   tail_d;
  idx_t   tail_q;
  assign wr_n   = wr_valid_i ? count_t'(wr_count_i) : '0;
  assign tail_d = wrap_add(head_q, (IdxW + 1)'(keep + wr_n));
  assign free_o = count_t'(IBUF_ENTRIES) - count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      tail_q  <= '0;
    end else if (kill_all_i) begin
      head_q  <= '0;
      count_q <= '0;
      tail_q  <= '0;
    end else begin
      head_q  <= wrap_add(head_q, (IdxW + 1)'(pop));
      // keep is count_q without a squash; F3 writes only blocks that survive it
      count_q <= keep - pop + wr_n;
      tail_q  <= tail_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Storage: entry e takes write slot k when e is k positions after tail_q. The select is a
  // compare of tail_q with a constant; each entry takes at most one slot (MAX_SLOTS is at most
  // IBUF_ENTRIES), so the data is an AND-OR of the slots and the late write data and count
  // meet only the last mux and the enable.
  // ---------------------------------------------------------------------------------------
  logic [IBUF_ENTRIES-1:0][MAX_SLOTS-1:0] wr_sel;  // entry e takes slot k
  logic [MAX_SLOTS-1:0] wr_used;  // slot k carries an instruction
  logic [IBUF_ENTRIES-1:0] wr_en;
  wk_fetch_insn_t [IBUF_ENTRIES-1:0] wr_data;

  always_comb begin
    for (int k = 0; k < MAX_SLOTS; k++) begin
      wr_used[k] = wr_valid_i && (k < int'(wr_count_i));
    end
  end

  always_comb begin
    for (int e = 0; e < IBUF_ENTRIES; e++) begin
      for (int k = 0; k < MAX_SLOTS; k++) begin
        int unsigned pos;  // tail position at which slot k lands in entry e
        pos = e + IBUF_ENTRIES - k;
        if (pos >= IBUF_ENTRIES) pos = pos - IBUF_ENTRIES;
        wr_sel[e][k] = (tail_q == idx_t'(pos));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < IBUF_ENTRIES; e++) begin
      wr_en[e]   = |(wr_sel[e] & wr_used);
      wr_data[e] = '0;
      for (int k = 0; k < MAX_SLOTS; k++) begin
        if (wr_sel[e][k]) wr_data[e] = wr_data[e] | wr_slot_i[k];
      end
    end
  end

  // A write in a squash cycle comes only from a block that survives it, so it is kept.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < IBUF_ENTRIES; e++) begin
      if (wr_en[e]) entry_q[e] <= wr_data[e];
    end
  end

  assign busy_o = (count_q != '0);

endmodule
