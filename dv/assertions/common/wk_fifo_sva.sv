// wk_fifo_sva: checker for wk_fifo, bound to every instance.
// The count stays within 0..DEPTH and changes by push minus pop (or clears on flush), the flags
// agree with it, in_ready_o follows its rule, and the output holds until taken unless flushed.
module wk_fifo_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  in_valid_i,
    input logic                  in_ready_o,
    input logic                  out_valid_o,
    input logic                  out_ready_i,
    input logic [     WIDTH-1:0] out_data_o,
    input logic [CountWidth-1:0] count_o,
    input logic                  empty_o,
    input logic                  full_o
);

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

endmodule
