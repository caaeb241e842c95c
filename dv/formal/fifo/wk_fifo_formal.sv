// wk_fifo_formal: SymbiYosys harness of wk_fifo, bound into the proved instance.
// Immediate assertions only (the form the Yosys proof takes); each has a concurrent twin of the
// same name after its f_ prefix (a_) in wk_fifo_sva, which the Verilator unit test runs.
// Inputs are free; the first step is in reset and rst_ni may fall again at any later step.
// A tracked word, picked by a free input at any push, must leave the FIFO in order and
// unchanged. The invariants over the pointers and the storage make the properties inductive.
module wk_fifo_formal #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  in_valid_i,
    input logic                  in_ready_o,
    input logic [     WIDTH-1:0] in_data_i,
    input logic                  out_valid_o,
    input logic                  out_ready_i,
    input logic [     WIDTH-1:0] out_data_o,
    input logic [CountWidth-1:0] count_o,
    input logic                  empty_o,
    input logic                  full_o,
    // Internal state of the instance
    input logic [  PtrWidth-1:0] wr_ptr_q,
    input logic [  PtrWidth-1:0] rd_ptr_q,
    input logic [     WIDTH-1:0] mem_q      [DEPTH]
);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  // Slot at a distance below DEPTH past a pointer, wrapped by comparison.
  function automatic ptr_t slot_at(ptr_t ptr, count_t offset);
    int unsigned sum;
    sum = 32'(ptr) + 32'(offset);
    return (sum >= DEPTH) ? ptr_t'(sum - DEPTH) : ptr_t'(sum);
  endfunction

  // The first step is in reset; live_q as in the checker: high from the edge after a reset.
  logic init_q = 1'b1;
  logic live_q;
  logic off;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  logic push;
  logic pop;

  assign push = in_valid_i & in_ready_o;
  assign pop  = out_valid_o & out_ready_i;

  // Tracked word: taken at a push when pick is high and no word is tracked; its distance from
  // the head counts down with each pop; it ends when it leaves or at a flush.
  logic               pick;
  logic   [     31:0] unused_const;
  logic               trk_q;
  logic   [WIDTH-1:0] trk_data_q;
  count_t             trk_pos_q;

  wk_formal_free u_free (
      .seq_o  (pick),
      .const_o(unused_const),
      .init_o ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q     <= 1'b0;
      trk_pos_q <= '0;
    end else if (flush_i) begin
      trk_q <= 1'b0;
    end else if (trk_q) begin
      if (pop && trk_pos_q == '0) trk_q <= 1'b0;
      else if (pop) trk_pos_q <= trk_pos_q - 1'b1;
    end else if (push && pick) begin
      trk_q     <= 1'b1;
      trk_pos_q <= count_o - count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!trk_q && push && pick) trk_data_q <= in_data_i;
  end

  // Properties at every step (reset included).
  always_comb begin
    f_count_range : assert (32'(count_o) <= DEPTH);
    f_empty : assert (empty_o == (count_o == '0) && out_valid_o == !empty_o);
    f_full : assert (full_o == (32'(count_o) == DEPTH));
    f_in_ready : assert (in_ready_o == (!full_o || out_ready_i));
    f_ptr_range : assert (32'(wr_ptr_q) < DEPTH && 32'(rd_ptr_q) < DEPTH);
    f_ptr_count : assert (wr_ptr_q == slot_at(rd_ptr_q, count_o) || 32'(count_o) == DEPTH);
    f_full_ptrs : assert (wr_ptr_q == rd_ptr_q || 32'(count_o) != DEPTH);
    f_trk_inside : assert (!trk_q || trk_pos_q < count_o);
    f_trk_stored : assert (!trk_q || mem_q[slot_at(rd_ptr_q, trk_pos_q)] == trk_data_q);
    f_trk_order : assert (!trk_q || trk_pos_q != '0 || (out_valid_o && out_data_o == trk_data_q));
  end

  // Reachability (mode cover only; the proof ignores them): push and pop when full, a word
  // tracked behind DEPTH-1 others, the tracked word leaving a full FIFO.
  always_comb begin
    c_push_pop_full : cover (full_o && push && pop);
    c_trk_deep : cover (trk_q && 32'(trk_pos_q) == DEPTH - 1);
    c_trk_leaves_full : cover (trk_q && trk_pos_q == '0 && pop && full_o);
  end

  // Properties over the last edge, when it was out of reset.
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni)) begin
      if (!$past(flush_i)) begin
        f_count_step :
        assert (32'(count_o) == 32'($past(count_o)) + 32'($past(push)) - 32'($past(pop)));
      end
      if ($past(flush_i)) begin
        f_flush_empties : assert (count_o == '0);
      end
      if ($past(out_valid_o && !out_ready_i && !flush_i)) begin
        f_out_held : assert (out_valid_o && out_data_o == $past(out_data_o));
      end
    end
  end

endmodule
