// fakeram7_64x256: simulation model of the ASAP7 technology macro of that name, a single-port RAM
// of 64 words of 256 bits with no write mask. Not for synthesis: the flow uses the macro's liberty
// and LEF views. Behaviour and latency: see wk_sram_1p_model.
module fakeram7_64x256 (
    input  logic         clk,      // macro clock
    input  logic         ce_in,    // chip enable
    input  logic         we_in,    // write enable (with ce_in)
    input  logic [  5:0] addr_in,  // word address
    input  logic [255:0] wd_in,    // write data
    output logic [255:0] rd_out    // read data
);

  wk_sram_1p_model #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
