// wk_isu_regfile: physical register file as a flop array, NR read ports and NW write ports.
// Reads are combinational (a register read in the cycle after its write returns the new
// value; a write in the same cycle is not seen: the bypass network covers it). Writes take
// effect at the edge. Two write ports never name the same register in a cycle (one producer
// per register), so each register's write select is an AND-OR multiplexer. With ZERO_REG,
// register 0 is not stored and reads as zero (integer x0). Storage has no reset.
module wk_isu_regfile
  import wk_pkg::*;
#(
    parameter int unsigned NREGS    = 64,
    parameter int unsigned NR       = 2,
    parameter int unsigned NW       = 1,
    parameter bit          ZERO_REG = 1'b0
) (
    input  logic              clk_i,    // clock
    // Read ports
    input  wk_preg_t [NR-1:0] raddr_i,  // register per read port
    output wk_xlen_t [NR-1:0] rdata_o,  // its value
    // Write ports
    input  logic     [NW-1:0] we_i,     // write enable per write port
    input  wk_preg_t [NW-1:0] waddr_i,  // register per write port
    input  wk_xlen_t [NW-1:0] wdata_i   // value per write port
);

  if (NREGS < 2 || NREGS > (1 << PREG_W) || NR < 1 || NW < 1) begin : g_bad_param
    $error("wk_isu_regfile: NREGS must be 2 to 2**PREG_W, NR and NW at least 1");
  end

  localparam int unsigned FIRST = ZERO_REG ? 1 : 0;
  localparam int unsigned IDX_W = $clog2(NREGS);

  wk_xlen_t regs[NREGS];  // read view of the registers

  for (genvar r = 0; r < NREGS; r++) begin : g_reg
    if (r < FIRST) begin : g_zero
      assign regs[r] = '0;
    end else begin : g_store
      logic     we;
      wk_xlen_t wdata;
      wk_xlen_t value_q;
      always_comb begin
        we = 1'b0;
        wdata = '0;
        for (int unsigned w = 0; w < NW; w++) begin
          if (we_i[w] && (32'(waddr_i[w]) == r)) begin
            we = 1'b1;
            wdata = wdata | wdata_i[w];
          end
        end
      end
      always_ff @(posedge clk_i) begin
        if (we) value_q <= wdata;
      end
      assign regs[r] = value_q;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NR; p++) begin
      rdata_o[p] = '0;
      if (32'(raddr_i[p]) < NREGS) rdata_o[p] = regs[raddr_i[p][IDX_W-1:0]];
    end
  end

endmodule
