// wk_btbpf_shadow_l1: compressed shadow tag array of the L1-BTB for the prefetch filter.
// The L1-BTB's sets and ways in flops: valid and compressed tag. Every L1-BTB write (wr_i,
// the block and the one-hot way the L1-BTB chose) is written into set fold(pc), that way, at
// the same edge as the L1-BTB, so the copy holds every entry the L1-BTB holds.
// Query: q_hit_o, combinational from the registers, when a valid way of set fold(q_pc_i)
// holds ctag(q_pc_i). No handshake. Reset: every way invalid.
module wk_btbpf_shadow_l1
  import wk_pkg::*;
  import wk_bpu_pkg::*;
  import wk_btbpf_pkg::*;
#(
    parameter int unsigned L1BTB_ENTRIES = wk_cfg_pkg::L1BTB_ENTRIES,
    parameter int unsigned L1BTB_WAYS = wk_cfg_pkg::L1BTB_WAYS
) (
    input  logic            clk_i,     // clock
    input  logic            rst_ni,    // asynchronous reset, active low
    input  wk_bpu_pf_l1wr_t wr_i,      // L1-BTB write copy
    input  wk_vaddr_t       q_pc_i,    // filter query: block start PC
    input  wk_btbpf_ctag_t  q_ctag_i,  // ... and its compressed tag
    output logic            q_hit_o
);

  localparam int unsigned Sets = L1BTB_ENTRIES / L1BTB_WAYS;
  localparam int unsigned SetW = (Sets > 1) ? $clog2(Sets) : 1;

  if (L1BTB_WAYS != wk_cfg_pkg::L1BTB_WAYS) begin : g_bad_ways
    $error("wk_btbpf_shadow_l1: L1BTB_WAYS must match wk_cfg_pkg (write copy width)");
  end
  if ((Sets < 2) || ((Sets & (Sets - 1)) != 0) || (L1BTB_ENTRIES % L1BTB_WAYS != 0))
  begin : g_bad_entries
    $error("wk_btbpf_shadow_l1: L1BTB_ENTRIES / L1BTB_WAYS must be a power of two, at least 2");
  end

  logic           [L1BTB_WAYS-1:0] valid_q [Sets];
  wk_btbpf_ctag_t                  ctag_q  [Sets] [L1BTB_WAYS];

  logic           [      SetW-1:0] wr_set;
  logic           [      SetW-1:0] q_set;
  wk_btbpf_ctag_t                  wr_ctag;
  logic           [L1BTB_WAYS-1:0] q_match;

  assign wr_set  = SetW'(bpu_fold(wr_i.pc, SetW));
  assign wr_ctag = btbpf_ctag(wr_i.pc);
  assign q_set   = SetW'(bpu_fold(q_pc_i, SetW));

  for (genvar w = 0; w < L1BTB_WAYS; w++) begin : g_q
    assign q_match[w] = valid_q[q_set][w] && (ctag_q[q_set][w] == q_ctag_i);
  end

  assign q_hit_o = |q_match;

  for (genvar s = 0; s < Sets; s++) begin : g_set
    logic [L1BTB_WAYS-1:0] we;
    assign we = (wr_i.valid && (wr_set == SetW'(s))) ? wr_i.way : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q[s] <= '0;
      else valid_q[s] <= valid_q[s] | we;
    end

    for (genvar w = 0; w < L1BTB_WAYS; w++) begin : g_way
      always_ff @(posedge clk_i) begin
        if (we[w]) ctag_q[s][w] <= wr_ctag;
      end
    end
  end

endmodule
