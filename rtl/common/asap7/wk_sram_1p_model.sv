// wk_sram_1p_model: behavioural simulation model of an ASAP7 single-port RAM macro (fakeram7_*,
// fakeram_*), shared by the per-macro model modules. Simulation only: synthesis uses the macro's
// liberty and LEF views and treats the macro modules as black boxes.
// At a rising clk with ce_in high: we_in high writes wd_in at addr_in; we_in low reads addr_in,
// and rd_out presents the word after the edge (one cycle latency). No write mask.
// The model is pessimistic where the macro does not define its output: after a write or a cycle
// with ce_in low, rd_out is X.
module wk_sram_1p_model #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,      // macro clock
    input  logic                 ce_in,    // chip enable
    input  logic                 we_in,    // write enable (with ce_in)
    input  logic [AddrWidth-1:0] addr_in,  // word address
    input  logic [    WIDTH-1:0] wd_in,    // write data
    output logic [    WIDTH-1:0] rd_out    // read data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
