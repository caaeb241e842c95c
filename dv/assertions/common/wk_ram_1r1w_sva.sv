// wk_ram_1r1w_sva: checker for wk_ram_1r1w, bound to every instance.
// Checks known control inputs, addresses below DEPTH, rdata_o held between reads, and the
// read-during-write behaviour callers rely on: a read of the word written in the same cycle
// returns the new data.
module wk_ram_1r1w_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    WIDTH-1:0] wdata_i,
    input logic                 re_i,
    input logic [AddrWidth-1:0] raddr_i,
    input logic [    WIDTH-1:0] rdata_o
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

  logic collision;

  assign collision = re_i && we_i && raddr_i == waddr_i;

  a_enables_known :
  assert property (!$isunknown({we_i, re_i}));

  a_waddr_range :
  assert property (we_i |-> !$isunknown(waddr_i) && 32'(waddr_i) < DEPTH);

  a_raddr_range :
  assert property (re_i |-> !$isunknown(raddr_i) && 32'(raddr_i) < DEPTH);

  a_rdata_held :
  assert property (!re_i |=> $stable(rdata_o));

  a_read_during_write_new_data :
  assert property (collision |=> rdata_o == $past(wdata_i));

endmodule
