// fakeregfile_128x64: simulation model of the ASAP7 technology macro of that name, a register file
// of 128 words of 64 bits with one read and one write port and a bit write mask. Not for synthesis:
// the flow uses the macro's liberty and LEF views. Behaviour and latency: see wk_regfile_model.
module fakeregfile_128x64 (
    input  logic        rclk,       // read clock
    input  logic        ren_in,     // read enable
    input  logic [ 6:0] raddr_in,   // read address
    output logic [63:0] rdata_out,  // read data
    input  logic        wclk,       // write clock
    input  logic        wen_in,     // write enable
    input  logic [ 6:0] waddr_in,   // write address
    input  logic [63:0] wdata_in,   // write data
    input  logic [63:0] wmask_in    // per-bit write enable
);

  wk_regfile_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
