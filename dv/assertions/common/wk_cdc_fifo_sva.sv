// wk_cdc_fifo_sva: checker for wk_cdc_fifo, bound to every instance.
// Per domain: the Gray pointer sent to the other side changes by at most one bit per edge, the
// occupancy seen locally stays within DEPTH, the write side is not ready and the read side not
// valid in reset, and the read side holds rd_valid_o and rd_data_o until the entry is taken.
module wk_cdc_fifo_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PtrWidth = $clog2(DEPTH) + 1
) (
    input logic                wr_clk_i,
    input logic                wr_side_rst_n,
    input logic                wr_ready_o,
    input logic [PtrWidth-1:0] wr_ptr_q,
    input logic [PtrWidth-1:0] wr_gray_q,
    input logic [PtrWidth-1:0] wr_rd_gray,
    input logic                rd_clk_i,
    input logic                rd_side_rst_n,
    input logic                rd_valid_o,
    input logic                rd_ready_i,
    input logic [   WIDTH-1:0] rd_data_o,
    input logic [PtrWidth-1:0] rd_ptr_q,
    input logic [PtrWidth-1:0] rd_gray_q,
    input logic [PtrWidth-1:0] rd_wr_gray
);

  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  // Low from a reset until the edge after it, so that a reset pulse between two edges also
  // disables the properties that span them.
  logic wr_live_q;
  logic rd_live_q;
  // The first edge of each clock takes the flops out of their initial state (a reset that is
  // already low at time zero has no edge to act on), so the reset checks start after it.
  bit   wr_started = 1'b0;
  bit   rd_started = 1'b0;
  logic wr_off;
  logic rd_off;
  ptr_t wr_occupancy;
  ptr_t rd_occupancy;

  always_ff @(posedge wr_clk_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_live_q <= 1'b0;
    else wr_live_q <= 1'b1;
  end

  always_ff @(posedge rd_clk_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_live_q <= 1'b0;
    else rd_live_q <= 1'b1;
  end

  always @(posedge wr_clk_i) wr_started <= 1'b1;
  always @(posedge rd_clk_i) rd_started <= 1'b1;

  assign wr_off = !wr_started || !wr_side_rst_n || !wr_live_q;
  assign rd_off = !rd_started || !rd_side_rst_n || !rd_live_q;
  assign wr_occupancy = wr_ptr_q - gray_to_bin(wr_rd_gray);
  assign rd_occupancy = gray_to_bin(rd_wr_gray) - rd_ptr_q;

  // Write domain
  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk_i) disable iff (wr_off) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1);

  a_wr_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (wr_off) 32'(wr_occupancy) <= DEPTH);

  a_wr_not_ready_in_reset :
  assert property (@(posedge wr_clk_i) wr_started && !wr_side_rst_n |-> !wr_ready_o);

  // Read domain
  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk_i) disable iff (rd_off) $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1);

  a_rd_occupancy :
  assert property (@(posedge rd_clk_i) disable iff (rd_off) 32'(rd_occupancy) <= DEPTH);

  a_rd_not_valid_in_reset :
  assert property (@(posedge rd_clk_i) rd_started && !rd_side_rst_n |-> !rd_valid_o);

  a_rd_held :
  assert property (@(posedge rd_clk_i) disable iff (rd_off)
                   rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_data_o
  ));

endmodule
