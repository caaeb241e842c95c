// wk_btbpf_pfq_sva: checker for wk_btbpf_pfq, bound to every instance by wk_btbpf_bind.sv.
// The count stays within the queue, writes never exceed the free entries, a pop only of a
// valid head, and no two valid entries hold the same compressed tag (duplicate suppression).
// The count changes by the writes minus the pop, the write pointer is the read pointer plus the
// count, and a tracked entry (the lowest candidate written while none is tracked) stays in its
// slot and reaches the head in order with its PC, tag and chain tag unchanged. These are the
// concurrent twins of the SymbiYosys harness's properties (dv/formal/btbpf_pfq, same names
// after the prefix).
module wk_btbpf_pfq_sva #(
    parameter int unsigned PFQ_ENTRIES = 8,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned CTAG_W = 10,
    parameter int unsigned PC_W = 64,
    parameter int unsigned CHAIN_W = 3,
    parameter int unsigned NCAND = 3,
    localparam int unsigned PtrW = $clog2(PFQ_ENTRIES)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic [    COUNT_W-1:0] count_q,
    input logic [    COUNT_W-1:0] n_write,
    input logic                   pop_i,
    input logic                   head_valid_o,
    input logic [PFQ_ENTRIES-1:0] entry_valid,
    input logic [     CTAG_W-1:0] ctag_q      [PFQ_ENTRIES],
    // Candidates, head and the rest of the state, for the pointer and order checks
    input logic [       PC_W-1:0] cand_pc_i   [      NCAND],
    input logic [     CTAG_W-1:0] cand_ctag_i [      NCAND],
    input logic [    CHAIN_W-1:0] cand_chain_i[      NCAND],
    input logic [      NCAND-1:0] cand_write_o,
    input logic [       PC_W-1:0] head_pc_o,
    input logic [     CTAG_W-1:0] head_ctag_o,
    input logic [    CHAIN_W-1:0] head_chain_o,
    input logic                   do_pop,
    input logic [       PtrW-1:0] rd_ptr_q,
    input logic [       PtrW-1:0] wr_ptr_q,
    input logic [    COUNT_W-1:0] pos         [      NCAND],
    input logic [       PC_W-1:0] pc_q        [PFQ_ENTRIES],
    input logic [    CHAIN_W-1:0] chain_q     [PFQ_ENTRIES]
);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off); a_count_bound :
  assert property (count_q <= COUNT_W'(PFQ_ENTRIES));

  a_no_overflow :
  assert property ((count_q + n_write) <= COUNT_W'(PFQ_ENTRIES));

  a_pop_valid :
  assert property (pop_i |-> head_valid_o);

  a_valid_count :
  assert property ($countones(entry_valid) == int'(count_q));

  logic dup;
  always_comb begin
    dup = 1'b0;
    for (int unsigned i = 0; i < PFQ_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < PFQ_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && (ctag_q[i] == ctag_q[j])) dup = 1'b1;
      end
    end
  end

  a_no_duplicate :
  assert property (!dup);

  a_count_step :
  assert property (!flush_i |=> count_q == $past(count_q + n_write - COUNT_W'(do_pop)));

  a_ptr_count :
  assert property (wr_ptr_q == rd_ptr_q + ptr_t'(count_q));

  // Tracked entry: the lowest candidate written while none is tracked; its distance from the
  // head counts down with each pop; it ends when it leaves or at a flush.
  logic                      trk_q;
  count_t                    trk_pos_q;
  logic        [   PC_W-1:0] trk_pc_q;
  logic        [ CTAG_W-1:0] trk_ctag_q;
  logic        [CHAIN_W-1:0] trk_chain_q;
  int unsigned               first_write;
  ptr_t                      trk_slot;

  always_comb begin
    first_write = 0;
    for (int c = NCAND - 1; c >= 0; c--) begin
      if (cand_write_o[c]) first_write = c;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q     <= 1'b0;
      trk_pos_q <= '0;
    end else if (flush_i) begin
      trk_q <= 1'b0;
    end else if (trk_q) begin
      if (do_pop && trk_pos_q == '0) trk_q <= 1'b0;
      else if (do_pop) trk_pos_q <= trk_pos_q - 1'b1;
    end else if (cand_write_o != '0) begin
      trk_q     <= 1'b1;
      trk_pos_q <= count_q + pos[first_write] - COUNT_W'(do_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!trk_q && cand_write_o != '0) begin
      trk_pc_q    <= cand_pc_i[first_write];
      trk_ctag_q  <= cand_ctag_i[first_write];
      trk_chain_q <= cand_chain_i[first_write];
    end
  end

  assign trk_slot = rd_ptr_q + ptr_t'(trk_pos_q);

  a_trk_inside :
  assert property (trk_q |-> trk_pos_q < count_q);

  a_trk_stored :
  assert property (trk_q |-> pc_q[trk_slot] == trk_pc_q && ctag_q[trk_slot] == trk_ctag_q &&
                   chain_q[trk_slot] == trk_chain_q);

  a_trk_order :
  assert property (trk_q && trk_pos_q == '0 |-> head_valid_o && head_pc_o == trk_pc_q &&
                   head_ctag_o == trk_ctag_q && head_chain_o == trk_chain_q);

endmodule
