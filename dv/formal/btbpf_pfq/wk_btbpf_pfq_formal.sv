// wk_btbpf_pfq_formal: SymbiYosys harness of the L1-BTB prefetch queue wk_btbpf_pfq, bound into
// the proved instance. Immediate assertions only (the form the Yosys proof takes); each has a
// concurrent twin of the same name after its f_ prefix (a_) in wk_btbpf_pfq_sva, which the
// prefetcher's unit test runs. Inputs are free; the first step is in reset and rst_ni may fall
// again at any later step. Proved: the count stays within the queue and the writes within the
// free entries, the valid entries are the count, no two valid entries hold the same compressed
// tag, the write pointer is the read pointer plus the count, and a tracked entry (a written
// candidate picked by free inputs) reaches the head in order with its PC, tag and chain tag
// unchanged; the invariants over the pointers and the storage make it inductive.
module wk_btbpf_pfq_formal
  import wk_pkg::*;
  import wk_btbpf_pkg::*;
#(
    parameter int unsigned PFQ_ENTRIES = 8,
    parameter int unsigned CHAIN_W = 3,
    parameter int unsigned NCAND = 3,
    localparam int unsigned CountW = $clog2(PFQ_ENTRIES + 1),
    localparam int unsigned PtrW = $clog2(PFQ_ENTRIES)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             flush_i,
    input wk_vaddr_t                        cand_pc_i   [      NCAND],
    input wk_btbpf_ctag_t                   cand_ctag_i [      NCAND],
    input logic           [    CHAIN_W-1:0] cand_chain_i[      NCAND],
    input logic                             head_valid_o,
    input wk_vaddr_t                        head_pc_o,
    input wk_btbpf_ctag_t                   head_ctag_o,
    input logic           [    CHAIN_W-1:0] head_chain_o,
    input logic           [      NCAND-1:0] cand_write_o,
    // Internal state of the instance
    input logic           [     CountW-1:0] count_q,
    input logic           [     CountW-1:0] n_write,
    input logic                             do_pop,
    input logic           [       PtrW-1:0] rd_ptr_q,
    input logic           [       PtrW-1:0] wr_ptr_q,
    input logic           [PFQ_ENTRIES-1:0] entry_valid,
    input logic           [     CountW-1:0] pos         [      NCAND],
    input wk_vaddr_t                        pc_q        [PFQ_ENTRIES],
    input wk_btbpf_ctag_t                   ctag_q      [PFQ_ENTRIES],
    input logic           [    CHAIN_W-1:0] chain_q     [PFQ_ENTRIES]
);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  // The first step is in reset; live_q as in the checker: high from the edge after a reset.
  logic init_q = 1'b1;
  logic live_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Tracked entry: candidate `which` (any below NCAND, fixed per trace) when it is written with
  // pick high and nothing is tracked; its distance from the head counts down with each pop.
  logic               pick;
  logic        [31:0] which_any;
  int unsigned        which;

  wk_formal_free u_free (
      .seq_o  (pick),
      .const_o(which_any),
      .init_o ()
  );

  always_comb begin
    assume (which_any < NCAND);
  end

  assign which = which_any;

  logic                         trk_q;
  count_t                       trk_pos_q;
  wk_vaddr_t                    trk_pc_q;
  wk_btbpf_ctag_t               trk_ctag_q;
  logic           [CHAIN_W-1:0] trk_chain_q;
  logic                         trk_take;

  assign trk_take = !trk_q && pick && cand_write_o[which];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q     <= 1'b0;
      trk_pos_q <= '0;
    end else if (flush_i) begin
      trk_q <= 1'b0;
    end else if (trk_q) begin
      if (do_pop && trk_pos_q == '0) trk_q <= 1'b0;
      else if (do_pop) trk_pos_q <= trk_pos_q - 1'b1;
    end else if (trk_take) begin
      trk_q     <= 1'b1;
      trk_pos_q <= count_q + pos[which] - count_t'(do_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_take) begin
      trk_pc_q    <= cand_pc_i[which];
      trk_ctag_q  <= cand_ctag_i[which];
      trk_chain_q <= cand_chain_i[which];
    end
  end

  logic dup;
  int   valid_ones;
  ptr_t trk_slot;

  always_comb begin
    dup = 1'b0;
    valid_ones = 0;
    for (int unsigned i = 0; i < PFQ_ENTRIES; i++) begin
      valid_ones += int'(entry_valid[i]);
      for (int unsigned j = i + 1; j < PFQ_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && (ctag_q[i] == ctag_q[j])) dup = 1'b1;
      end
    end
  end

  assign trk_slot = rd_ptr_q + ptr_t'(trk_pos_q);

  // Properties at every step (reset included).
  always_comb begin
    f_count_bound : assert (count_q <= CountW'(PFQ_ENTRIES));
    f_no_overflow : assert ((count_q + n_write) <= CountW'(PFQ_ENTRIES));
    f_valid_count : assert (valid_ones == int'(count_q));
    f_no_duplicate : assert (!dup);
    f_ptr_count : assert (wr_ptr_q == rd_ptr_q + ptr_t'(count_q));
    f_trk_inside : assert (!trk_q || trk_pos_q < count_q);
    f_trk_stored :
    assert (!trk_q || (pc_q[trk_slot] == trk_pc_q && ctag_q[trk_slot] == trk_ctag_q &&
                       chain_q[trk_slot] == trk_chain_q));
    f_trk_order :
    assert (!trk_q || trk_pos_q != '0 || (head_valid_o && head_pc_o == trk_pc_q &&
                                          head_ctag_o == trk_ctag_q &&
                                          head_chain_o == trk_chain_q));
  end

  // Reachability (mode cover only; the proof ignores them): a full queue, three writes in one
  // cycle, the tracked entry leaving a full queue.
  always_comb begin
    c_full : cover (count_q == CountW'(PFQ_ENTRIES));
    c_all_write : cover (&cand_write_o);
    c_trk_leaves_full :
    cover (trk_q && trk_pos_q == '0 && do_pop && count_q == CountW'(PFQ_ENTRIES));
  end

  // Properties over the last edge, when it was out of reset.
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni) && !$past(flush_i)) begin
      f_count_step : assert (count_q == $past(count_q + n_write - CountW'(do_pop)));
    end
  end

  logic unused_live;
  assign unused_live = live_q;

endmodule
