// wk_ram_1p_sva: checker for wk_ram_1p, bound to every instance.
// Checks known control inputs, addresses below DEPTH, and rdata_o held between reads.
module wk_ram_1p_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 req_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] addr_i,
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

  default disable iff (off); a_req_known :
  assert property (!$isunknown(req_i));

  a_access_known :
  assert property (req_i |-> !$isunknown({we_i, addr_i}));

  a_addr_range :
  assert property (req_i |-> 32'(addr_i) < DEPTH);

  // Read data changes only in the cycle after a read.
  a_rdata_held :
  assert property (!(req_i && !we_i) |=> $stable(rdata_o));

endmodule
