// wk_regfile_model: behavioural simulation model of an ASAP7 register-file macro
// (fakeregfile_*), shared by the per-macro model modules. Simulation only: synthesis uses the
// macro's liberty and LEF views and treats the macro modules as black boxes.
// Write port: at a rising wclk with wen_in high, the bits of wdata_in selected by wmask_in are
// written at waddr_in. Read port: at a rising rclk with ren_in high, rdata_out presents the word
// at raddr_in after the edge (one cycle latency).
// Pessimistic where the macro does not define its output: rdata_out is X after a cycle with
// ren_in low, and after a read of the word being written at the same edge (the model assumes
// rclk and wclk are the same clock, as the wrappers connect them).
module wk_regfile_model #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 rclk,       // read clock
    input  logic                 ren_in,     // read enable
    input  logic [AddrWidth-1:0] raddr_in,   // read address
    output logic [    WIDTH-1:0] rdata_out,  // read data
    input  logic                 wclk,       // write clock
    input  logic                 wen_in,     // write enable
    input  logic [AddrWidth-1:0] waddr_in,   // write address
    input  logic [    WIDTH-1:0] wdata_in,   // write data
    input  logic [    WIDTH-1:0] wmask_in    // per-bit write enable
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
