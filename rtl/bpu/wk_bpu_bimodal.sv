// wk_bpu_bimodal: bimodal direction predictor, BIMODAL_ENTRIES 2-bit saturating counters
// indexed by the fold of the block start PC.
// Up to 4,096 bits: a flop array reset to weakly not taken, read combinationally with the P1
// PC (rd_pc_i). Above: a wk_ram_1r1w read at every edge with the PC being loaded into the P1
// register (rd_next_pc_i), so that its word is on the RAM output during P1; after reset a
// sweep writes weakly not taken into every word, and until it ends P1 reads weakly not taken
// and training writes are dropped (busy_o). Both read the value written at earlier edges.
// Write: wr_valid_i writes wr_ctr_i at the index of wr_pc_i at the edge.
module wk_bpu_bimodal
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned BIMODAL_ENTRIES = wk_cfg_pkg::BIMODAL_ENTRIES
) (
    input  logic            clk_i,         // clock
    input  logic            rst_ni,        // asynchronous reset, active low
    // P1 read
    input  wk_vaddr_t       rd_pc_i,       // P1 block start PC (flop array)
    input  wk_vaddr_t       rd_next_pc_i,  // PC loaded into the P1 register at this edge (RAM)
    output logic      [1:0] ctr_o,         // counter of rd_pc_i
    // Training write
    input  logic            wr_valid_i,
    input  wk_vaddr_t       wr_pc_i,       // block start PC
    input  logic      [1:0] wr_ctr_i,      // new counter value
    output logic            busy_o         // initialization sweep running (RAM only)
);

  localparam int unsigned IdxW = (BIMODAL_ENTRIES > 1) ? $clog2(BIMODAL_ENTRIES) : 1;
  localparam int unsigned FlopBitsMax = 4096;

  if ((BIMODAL_ENTRIES < 16) || ((BIMODAL_ENTRIES & (BIMODAL_ENTRIES - 1)) != 0))
  begin : g_bad_entries
    $error("wk_bpu_bimodal: BIMODAL_ENTRIES must be a power of two, at least 16");
  end

  typedef logic [IdxW-1:0] idx_t;

  idx_t wr_idx;
  assign wr_idx = idx_t'(bpu_fold(wr_pc_i, IdxW));

  if (2 * BIMODAL_ENTRIES <= FlopBitsMax) begin : g_flops

    idx_t       rd_idx;
    logic [1:0] ctr_q  [BIMODAL_ENTRIES];

    assign rd_idx = idx_t'(bpu_fold(rd_pc_i, IdxW));

    // The counters steer the next PC, so they are reset like control state.
    for (genvar i = 0; i < BIMODAL_ENTRIES; i++) begin : g_ctr
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) ctr_q[i] <= CTR_WEAK_NT;
        else if (wr_valid_i && (wr_idx == idx_t'(i))) ctr_q[i] <= wr_ctr_i;
      end
    end

    assign ctr_o  = ctr_q[rd_idx];
    assign busy_o = 1'b0;

    logic unused_next_pc;
    assign unused_next_pc = ^rd_next_pc_i;

  end else begin : g_ram

    logic       sweep_q;
    idx_t       sweep_idx_q;
    logic       read_in_sweep_q;
    logic       ram_we;
    idx_t       ram_waddr;
    logic [1:0] ram_wdata;
    logic [1:0] ram_rdata;

    // Initialization sweep: one word per cycle from index 0 after reset.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sweep_q         <= 1'b1;
        sweep_idx_q     <= '0;
        read_in_sweep_q <= 1'b1;
      end else begin
        read_in_sweep_q <= sweep_q;
        if (sweep_q) begin
          sweep_idx_q <= sweep_idx_q + idx_t'(1);
          if (sweep_idx_q == idx_t'(BIMODAL_ENTRIES - 1)) sweep_q <= 1'b0;
        end
      end
    end

    assign ram_we    = sweep_q || wr_valid_i;
    assign ram_waddr = sweep_q ? sweep_idx_q : wr_idx;
    assign ram_wdata = sweep_q ? CTR_WEAK_NT : wr_ctr_i;

    wk_ram_1r1w #(
        .WIDTH(2),
        .DEPTH(BIMODAL_ENTRIES)
    ) u_ctr (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we),
        .waddr_i(ram_waddr),
        .wdata_i(ram_wdata),
        .re_i   (1'b1),
        .raddr_i(idx_t'(bpu_fold(rd_next_pc_i, IdxW))),
        .rdata_o(ram_rdata)
    );

    // A word read while the sweep ran may not be initialized yet.
    assign ctr_o  = read_in_sweep_q ? CTR_WEAK_NT : ram_rdata;
    assign busy_o = sweep_q;

    logic unused_pc;
    assign unused_pc = ^rd_pc_i;

  end

endmodule
