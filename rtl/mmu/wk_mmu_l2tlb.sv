// wk_mmu_l2tlb: the L2 TLB (doc/mmu.rst), WAYS-way set-associative, one wk_ram_1p per way
// holding wk_tlb_entry_t, valid bits and superpage bits in flops. The set index is
// VPN[SetW-1:0] of the 4 KiB page that missed, for every page size: a 2 MiB or 1 GiB leaf is
// stored at the set of the page that was walked and matches any page of its range through its
// size. Lookup: the set is read in the request cycle (lk_valid_i) with its valid bits, the ways
// are compared in the next (s1_*); data and valid bits stay as read while no other read is made
// (a flush drops the compare in the caller). Fill: a write of the victim way (the first invalid,
// else a round-robin way) takes the port; the caller makes no lookup in that cycle.
// sfence.vma (sf_valid_i): rs1 = x0 invalidates every entry; rs1 = VA invalidates every way of
// the VA's set (where any 4 KiB entry of the VA lies) and every superpage entry (which may lie
// in any set), without a read: the tags are in RAM, and invalidating more than the fence
// selects is allowed. s1_inval_i invalidates the first matching way of the compare (an entry
// that needs A or D set, which the walk then replaces). Writes take effect at the end of the
// cycle; a fence cycle has no fill (walks answer nothing in a generation-advance cycle).
module wk_mmu_l2tlb
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned ENTRIES = 512,
    parameter int unsigned WAYS = 4,
    localparam int unsigned Sets = ENTRIES / WAYS,
    localparam int unsigned SetW = $clog2(Sets)
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Lookup: read in the request cycle, compare in the next
    input  logic          lk_valid_i,
    input  wk_vpn_t       lk_vpn_i,
    input  wk_vpn_t       s1_vpn_i,
    input  wk_asid_t      s1_asid_i,
    output logic          s1_hit_o,
    output wk_tlb_entry_t s1_entry_o,
    input  logic          s1_inval_i,
    // Fill
    input  logic          fill_i,
    input  wk_tlb_entry_t fill_entry_i,
    // sfence.vma
    input  logic          sf_valid_i,
    input  wk_sfence_t    sf_i
);

  if (WAYS < 1 || WAYS > 8 || (1 << $clog2(WAYS)) != WAYS) begin : g_bad_ways
    $error("wk_mmu_l2tlb: WAYS must be a power of two from 1 to 8");
  end
  if (Sets < 2 || (1 << SetW) != Sets || Sets * WAYS != ENTRIES) begin : g_bad_sets
    $error("wk_mmu_l2tlb: ENTRIES / WAYS must be a power of two of at least 2");
  end

  localparam int unsigned WayW = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned EntW = $bits(wk_tlb_entry_t);

  logic          [Sets-1:0][WAYS-1:0] valid_q;
  logic          [Sets-1:0][WAYS-1:0] super_q;  // the entry is a 2 MiB or 1 GiB leaf
  logic          [WayW-1:0]           rr_q;
  wk_tlb_entry_t [WAYS-1:0]           rdata;
  logic          [SetW-1:0]           fill_set;
  logic          [WAYS-1:0]           fill_way;  // one-hot

  assign fill_set = fill_entry_i.vpn[SetW-1:0];

  // Victim: the first invalid way of the set, else the round-robin way
  always_comb begin
    logic [WAYS-1:0] invalid;
    invalid  = ~valid_q[fill_set];
    fill_way = '0;
    if (invalid != '0) fill_way = invalid & ~(invalid - WAYS'(1));
    else fill_way[rr_q] = 1'b1;
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    wk_ram_1p #(
        .WIDTH(EntW),
        .DEPTH(Sets)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (fill_i ? fill_way[w] : lk_valid_i),
        .we_i   (fill_i),
        .addr_i (fill_i ? fill_set : lk_vpn_i[SetW-1:0]),
        .wdata_i(fill_entry_i),
        .rdata_o(rdata[w])
    );
  end

  logic [SetW-1:0] s1_set;
  logic [WAYS-1:0] hit_first;

  assign s1_set = s1_vpn_i[SetW-1:0];

  // The set of a by-address fence's VA
  logic [SetW-1:0] sf_set;
  logic            fill_super;

  assign sf_set = sf_i.vpn[SetW-1:0];
  assign fill_super = (fill_entry_i.size != PG_4K);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
    end else if (sf_valid_i) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        if (sf_i.all_va || (sf_set == SetW'(s))) valid_q[s] <= '0;
        else valid_q[s] <= valid_q[s] & ~super_q[s];
      end
    end else begin
      for (int unsigned s = 0; s < Sets; s++) begin
        logic [WAYS-1:0] v;
        v = valid_q[s];
        if (fill_i && (fill_set == SetW'(s))) v = v | fill_way;
        if (s1_inval_i && (s1_set == SetW'(s))) v = v & ~hit_first;
        valid_q[s] <= v;
      end
      if (fill_i) rr_q <= rr_q + WayW'(1);
    end
  end

  // Superpage bits: written with the way a fill takes (datapath of the valid bits).
  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (fill_way[w]) super_q[fill_set][w] <= fill_super;
      end
    end
  end

  // Valid bits of the read set, sampled with the read, so that the compare sees the ways as read
  // even when fills write the set while the compare stage waits.
  logic [WAYS-1:0] s1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
    end else if (lk_valid_i && !fill_i) begin
      s1_valid_q <= valid_q[lk_vpn_i[SetW-1:0]];
    end
  end

  // Compare (s1): the first matching way
  logic [WAYS-1:0] hit;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      hit[w] = s1_valid_q[w] && (rdata[w].g || (rdata[w].asid == s1_asid_i)) &&
          tlb_vpn_match(rdata[w].vpn, rdata[w].size, s1_vpn_i);
    end
    hit_first  = hit & ~(hit - WAYS'(1));
    s1_entry_o = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      s1_entry_o = s1_entry_o | (rdata[w] & {EntW{hit_first[w]}});
    end
  end
  assign s1_hit_o = |hit;

  // The set index is the low VPN bits; the tag compare uses the whole VPN of s1.
  logic unused_lk_vpn;
  assign unused_lk_vpn = ^lk_vpn_i[VPN_W-1:SetW];

  // The entries' ASIDs are in RAM: a fence's ASID selects nothing here (every form flushes at
  // least what it selects).
  logic unused_sf;
  assign unused_sf = ^{sf_i.all_asid, sf_i.asid, sf_i.vpn[VPN_W-1:SetW]};

endmodule
