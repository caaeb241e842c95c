// wk_mmu_wcache: walk cache of level-1 pointers (the PPN of a last-level table), in flops,
// fully associative over VPN[26:9] and the ASID, round-robin replacement. Lookup is
// combinational; a fill (one per cycle) and an sfence.vma invalidation take effect at the end of
// the cycle, the invalidation winning. A fill whose VPN[26:9] and ASID are already cached
// rewrites that entry.
module wk_mmu_wcache
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Lookup
    input  wk_vpn_t    lk_vpn_i,
    input  wk_asid_t   lk_asid_i,
    output logic       lk_hit_o,
    output wk_ppn_t    lk_ptr_o,
    // Fill
    input  logic       fill_i,
    input  wk_vpn_t    fill_vpn_i,
    input  wk_asid_t   fill_asid_i,
    input  wk_ppn_t    fill_ptr_i,
    // sfence.vma
    input  logic       sfence_valid_i,
    input  wk_sfence_t sfence_i
);

  if (ENTRIES < 1 || ENTRIES > 16) begin : g_bad_entries
    $error("wk_mmu_wcache: ENTRIES must be 1 to 16");
  end

  localparam int unsigned PtrW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned TagW = VPN_W - VPN_PART_W;  // VPN[26:9]

  logic     [ENTRIES-1:0]           valid_q;
  logic     [ENTRIES-1:0][TagW-1:0] tag_q;
  wk_asid_t [ENTRIES-1:0]           asid_q;
  wk_ppn_t  [ENTRIES-1:0]           ptr_q;
  logic     [   PtrW-1:0]           rr_q;

  logic     [ENTRIES-1:0]           lk_hit;
  logic     [ENTRIES-1:0]           fill_hit;
  logic     [ENTRIES-1:0]           fill_sel;
  logic     [ENTRIES-1:0]           sf_inval;

  always_comb begin
    lk_ptr_o = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      lk_hit[e] = valid_q[e] && (tag_q[e] == lk_vpn_i[VPN_W-1:VPN_PART_W])
          && (asid_q[e] == lk_asid_i);
      fill_hit[e] = valid_q[e] && (tag_q[e] == fill_vpn_i[VPN_W-1:VPN_PART_W])
          && (asid_q[e] == fill_asid_i);
      lk_ptr_o = lk_ptr_o | (ptr_q[e] & {PPN_W{lk_hit[e]}});
      sf_inval[e] = (sfence_i.all_va || (tag_q[e] == sfence_i.vpn[VPN_W-1:VPN_PART_W]))
          && (sfence_i.all_asid || (asid_q[e] == sfence_i.asid));
    end
  end
  assign lk_hit_o = |lk_hit;

  always_comb begin
    fill_sel = '0;
    if (fill_hit != '0) fill_sel = fill_hit;
    else fill_sel[rr_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (sfence_valid_i && sf_inval[e]) valid_q[e] <= 1'b0;
        else if (fill_i && fill_sel[e]) valid_q[e] <= 1'b1;
      end
      if (fill_i && (fill_hit == '0)) begin
        rr_q <= (rr_q == PtrW'(ENTRIES - 1)) ? '0 : rr_q + PtrW'(1);
      end
    end
  end

  // A pointer to a last-level table serves every VPN[8:0].
  logic unused_vpn;
  assign unused_vpn = ^{lk_vpn_i[VPN_PART_W-1:0], fill_vpn_i[VPN_PART_W-1:0]};

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (fill_i && fill_sel[e]) begin
        tag_q[e]  <= fill_vpn_i[VPN_W-1:VPN_PART_W];
        asid_q[e] <= fill_asid_i;
        ptr_q[e]  <= fill_ptr_i;
      end
    end
  end

endmodule
