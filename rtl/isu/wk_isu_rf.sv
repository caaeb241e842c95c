// wk_isu_rf: the issue unit's integer and FP register files (wk_isu_regfile) with their read
// ports assigned to the RR stages of the issue ports. Integer read ports: two per integer
// port, the memory port's rs1, one data port shared by the store-data port and an
// sfence.vma's rs2 on the memory port (the memory queue never grants both in one cycle), and
// the FP port's integer rs1. FP read ports: the FP port's rs1 to rs3 and the store data.
// Writes: every result bus writes the file its fp bit names at the edge that ends its W cycle.
// Latency: reads are combinational in RR (a register written at the end of the previous
// cycle reads its new value; a write of the same cycle is covered by the RR bypass of
// wk_isu_pipe). No handshakes, no reset (storage only).
module wk_isu_rf
  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter int unsigned NUM_INT_PREGS = INT_PREGS,
    parameter int unsigned NUM_FP_PREGS  = FP_PREGS
) (
    input  logic                         clk_i,            // clock
    // RR-stage source tags per issue port
    input  wk_isu_tag_t [      2:0][1:0] int_rr_tag_i,     // integer ports 0 to 2
    input  wk_isu_tag_t [      1:0]      mem_rr_tag_i,     // memory port rs1, rs2
    input  logic                         mem_rr_sfence_i,  // memory RR op is an sfence.vma rs2
    input  wk_isu_tag_t [      0:0]      std_rr_tag_i,     // store-data port
    input  wk_isu_tag_t [      2:0]      fp_rr_tag_i,      // FP port rs1 to rs3
    // Register values per issue port (RR)
    output wk_xlen_t    [      2:0][1:0] int_rr_data_o,    // integer ports 0 to 2, rs1 and rs2
    output wk_xlen_t    [      1:0]      mem_rr_data_o,    // memory port rs1, rs2 (sfence.vma)
    output wk_xlen_t    [      0:0]      std_rr_data_o,    // store data (either file)
    output wk_xlen_t    [      2:0]      fp_rr_data_o,     // FP port rs1 (either file), rs2, rs3
    // Result buses (W)
    input  wk_wb_t      [BUS_N-1:0]      wb_i              // buses 0 to 4
);

  // Integer register-file read ports
  localparam int unsigned INT_RD_N = 9;
  localparam int unsigned INT_RD_MEM = 6;  // memory rs1
  localparam int unsigned INT_RD_DATA = 7;  // store data or sfence.vma rs2
  localparam int unsigned INT_RD_FP = 8;  // FP port rs1 (integer source)
  // FP register-file read ports: FP port rs1..rs3, store data
  localparam int unsigned FP_RD_N = 4;
  localparam int unsigned FP_RD_DATA = 3;
  // FP register-file write ports: the LSU's and the FPU's result buses
  localparam int unsigned FP_WR_N = 2;

  wk_preg_t [INT_RD_N-1:0] int_raddr;
  wk_xlen_t [INT_RD_N-1:0] int_rdata;
  wk_preg_t [ FP_RD_N-1:0] fp_raddr;
  wk_xlen_t [ FP_RD_N-1:0] fp_rdata;
  logic     [   BUS_N-1:0] int_we;
  wk_preg_t [   BUS_N-1:0] int_waddr;
  wk_xlen_t [   BUS_N-1:0] int_wdata;
  logic     [ FP_WR_N-1:0] fp_we;
  wk_preg_t [ FP_WR_N-1:0] fp_waddr;
  wk_xlen_t [ FP_WR_N-1:0] fp_wdata;

  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      int_raddr[2*p]   = int_rr_tag_i[p][0].preg;
      int_raddr[2*p+1] = int_rr_tag_i[p][1].preg;
    end
    int_raddr[INT_RD_MEM]  = mem_rr_tag_i[0].preg;
    int_raddr[INT_RD_DATA] = mem_rr_sfence_i ? mem_rr_tag_i[1].preg : std_rr_tag_i[0].preg;
    int_raddr[INT_RD_FP]   = fp_rr_tag_i[0].preg;
    for (int unsigned o = 0; o < 3; o++) fp_raddr[o] = fp_rr_tag_i[o].preg;
    fp_raddr[FP_RD_DATA] = std_rr_tag_i[0].preg;
  end

  always_comb begin
    for (int unsigned b = 0; b < BUS_N; b++) begin
      int_we[b] = wb_i[b].valid && !wb_i[b].fp;
      int_waddr[b] = wb_i[b].pdst;
      int_wdata[b] = wb_i[b].data;
    end
    fp_we[0] = wb_i[BUS_LSU].valid && wb_i[BUS_LSU].fp;
    fp_waddr[0] = wb_i[BUS_LSU].pdst;
    fp_wdata[0] = wb_i[BUS_LSU].data;
    fp_we[1] = wb_i[BUS_FPU].valid && wb_i[BUS_FPU].fp;
    fp_waddr[1] = wb_i[BUS_FPU].pdst;
    fp_wdata[1] = wb_i[BUS_FPU].data;
  end

  wk_isu_regfile #(
      .NREGS   (NUM_INT_PREGS),
      .NR      (INT_RD_N),
      .NW      (BUS_N),
      .ZERO_REG(1'b1)
  ) u_int_rf (
      .clk_i  (clk_i),
      .raddr_i(int_raddr),
      .rdata_o(int_rdata),
      .we_i   (int_we),
      .waddr_i(int_waddr),
      .wdata_i(int_wdata)
  );

  wk_isu_regfile #(
      .NREGS   (NUM_FP_PREGS),
      .NR      (FP_RD_N),
      .NW      (FP_WR_N),
      .ZERO_REG(1'b0)
  ) u_fp_rf (
      .clk_i  (clk_i),
      .raddr_i(fp_raddr),
      .rdata_o(fp_rdata),
      .we_i   (fp_we),
      .waddr_i(fp_waddr),
      .wdata_i(fp_wdata)
  );

  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      int_rr_data_o[p][0] = int_rdata[2*p];
      int_rr_data_o[p][1] = int_rdata[2*p+1];
    end
    mem_rr_data_o[0] = int_rdata[INT_RD_MEM];
    mem_rr_data_o[1] = int_rdata[INT_RD_DATA];
    std_rr_data_o[0] = std_rr_tag_i[0].fp ? fp_rdata[FP_RD_DATA] : int_rdata[INT_RD_DATA];
    fp_rr_data_o[0]  = fp_rr_tag_i[0].fp ? fp_rdata[0] : int_rdata[INT_RD_FP];
    fp_rr_data_o[1]  = fp_rdata[1];
    fp_rr_data_o[2]  = fp_rdata[2];
  end

  // Only the register number of a tag is read, except the fp bit of the two sources that may
  // name either file (store data, FP rs1).
  logic unused_tag;
  assign unused_tag = ^{fp_rr_tag_i[1].fp, fp_rr_tag_i[2].fp, int_rr_tag_i, mem_rr_tag_i};

endmodule
