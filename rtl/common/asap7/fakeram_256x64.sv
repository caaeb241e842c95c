// fakeram_256x64: simulation model of the ASAP7 technology macro of that name, a single-port RAM of
// 256 words of 64 bits with no write mask. Not for synthesis: the flow uses the macro's liberty and
// LEF views. Behaviour and latency: see wk_sram_1p_model.
module fakeram_256x64 (
    input  logic        clk,      // macro clock
    input  logic        ce_in,    // chip enable
    input  logic        we_in,    // write enable (with ce_in)
    input  logic [ 7:0] addr_in,  // word address
    input  logic [63:0] wd_in,    // write data
    output logic [63:0] rd_out    // read data
);

  wk_sram_1p_model #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
