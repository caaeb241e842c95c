// wk_fifo_sva: checker for wk_fifo, bound to every instance.
// The count stays within 0..DEPTH and changes by push minus pop (or clears on flush), the flags
// agree with it, in_ready_o follows its rule, and the output holds until taken unless flushed.
// The write pointer is the read pointer plus the count, and a tracked word (the first one pushed
// while no word is tracked) stays in its slot and leaves in order and unchanged. These are the
// concurrent twins of the SymbiYosys harness's properties (dv/formal/fifo, same names after the
// prefix).
module wk_fifo_sva #(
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

  // Low from an asynchronous reset until the edge after it, so that a reset pulse between two
  // edges also disables the properties that span them.
  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off);

  logic push;
  logic pop;
  int   count_step;

  assign push = in_valid_i & in_ready_o;
  assign pop = out_valid_o & out_ready_i;
  assign count_step = 32'(push) - 32'(pop);

  // Tracked word: the first push while no word is tracked; its distance from the head counts
  // down with each pop; it ends when it leaves or at a flush.
  logic               trk_q;
  logic   [WIDTH-1:0] trk_data_q;
  count_t             trk_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q     <= 1'b0;
      trk_pos_q <= '0;
    end else if (flush_i) begin
      trk_q <= 1'b0;
    end else if (trk_q) begin
      if (pop && trk_pos_q == '0) trk_q <= 1'b0;
      else if (pop) trk_pos_q <= trk_pos_q - 1'b1;
    end else if (push) begin
      trk_q     <= 1'b1;
      trk_pos_q <= count_o - count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!trk_q && push) trk_data_q <= in_data_i;
  end

  a_count_range :
  assert property (32'(count_o) <= DEPTH);

  a_count_step :
  assert property (!flush_i |=> 32'(count_o) == 32'($past(count_o)) + $past(count_step));

  a_flush_empties :
  assert property (flush_i |=> count_o == '0);

  a_empty :
  assert property (empty_o == (count_o == '0) && out_valid_o == !empty_o);

  a_full :
  assert property (full_o == (32'(count_o) == DEPTH));

  a_in_ready :
  assert property (in_ready_o == (!full_o || out_ready_i));

  a_out_held :
  assert property (out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o));

  a_ptr_range :
  assert property (32'(wr_ptr_q) < DEPTH && 32'(rd_ptr_q) < DEPTH);

  a_ptr_count :
  assert property (wr_ptr_q == slot_at(rd_ptr_q, count_o) || 32'(count_o) == DEPTH);

  a_full_ptrs :
  assert property (32'(count_o) == DEPTH |-> wr_ptr_q == rd_ptr_q);

  a_trk_inside :
  assert property (trk_q |-> trk_pos_q < count_o);

  a_trk_stored :
  assert property (trk_q |-> mem_q[slot_at(rd_ptr_q, trk_pos_q)] == trk_data_q);

  a_trk_order :
  assert property (trk_q && trk_pos_q == '0 |-> out_valid_o && out_data_o == trk_data_q);

endmodule
