// wk_pmp: decoded PMP regions. Every cycle each region's pmpcfg byte and pmpaddr (and the
// pmpaddr below it, the lower bound of TOR) are decoded into a wk_pmp_region_t register:
// TOR keeps both bounds, NA4 and NAPOT keep the base and the mask of don't-care word bits
// (NAPOT: the trailing ones of pmpaddr and the bit above them). The checks (wk_pmp_check)
// then only compare. Latency: a CSR write is seen one cycle later; CSR writes refetch the next
// instruction, so no access sees the old decode.
module wk_pmp
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned REGIONS = wk_cfg_pkg::PMP_REGIONS
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // PMP registers of the CSR file
    input  logic           [REGIONS-1:0][           7:0] cfg_i,
    input  logic           [REGIONS-1:0][PMP_WORD_W-1:0] addr_i,
    // Decoded regions
    output wk_pmp_region_t [REGIONS-1:0]                 region_o
);

  if (REGIONS < 1 || REGIONS > 16) begin : g_bad_regions
    $error("wk_pmp: REGIONS must be 1 to 16");
  end

  localparam logic [1:0] AOff = 2'd0;
  localparam logic [1:0] ATor = 2'd1;
  localparam logic [1:0] ANa4 = 2'd2;

  wk_pmp_region_t [REGIONS-1:0] region_d;
  wk_pmp_region_t [REGIONS-1:0] region_q;

  always_comb begin
    for (int unsigned i = 0; i < REGIONS; i++) begin
      region_d[i].r = cfg_i[i][0];
      region_d[i].w = cfg_i[i][1];
      region_d[i].x = cfg_i[i][2];
      region_d[i].l = cfg_i[i][7];
      case (cfg_i[i][4:3])
        AOff: begin
          region_d[i].mode = PMP_OFF;
          region_d[i].lo   = addr_i[i];
          region_d[i].hi   = '0;
        end
        ATor: begin
          region_d[i].mode = PMP_TOR;
          region_d[i].lo   = (i == 0) ? '0 : addr_i[(i==0)?0 : i-1];
          region_d[i].hi   = addr_i[i];
        end
        ANa4: begin
          region_d[i].mode = PMP_NAPOT;
          region_d[i].lo   = addr_i[i];
          region_d[i].hi   = '0;
        end
        default: begin
          // y..y0 1..1 (k ones): the low k+1 word bits are don't-care
          region_d[i].mode = PMP_NAPOT;
          region_d[i].lo   = addr_i[i];
          region_d[i].hi   = addr_i[i] ^ (addr_i[i] + PMP_WORD_W'(1));
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= '0;
    end else begin
      region_q <= region_d;
    end
  end

  assign region_o = region_q;

endmodule
