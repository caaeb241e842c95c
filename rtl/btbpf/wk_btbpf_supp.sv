// wk_btbpf_supp: suppression table of the L1-BTB prefetcher (doc/btbpf.rst, Bias-aware
// suppression): SUPP_ENTRIES 2-bit saturating counters in flops, indexed by a hash of the
// branch that started a chain. Read: combinational from the registers (q_sat_o: the counter
// at q_idx_i is 3), for the trigger in T1. Training from the buffer's departures of the cycle
// (entries with a valid index only): a used entry untrains (counter to 0) before an unused one
// trains (counter + 1, saturating); one write per cycle, the lowest entry of the chosen kind.
// Aging: every SUPP_DECAY cycles the counter at the aging pointer steps down (saturating at 0)
// and the pointer advances; a training write of the same counter in that cycle wins.
// Latency: a write at an edge is read from the next cycle. No handshake. Reset: counters,
// pointer and interval count cleared. unused_o: a cycle with an unused departure (any index).
module wk_btbpf_supp
  import wk_pkg::*;
  import wk_btbpf_pkg::*;
#(
    parameter int unsigned SUPP_ENTRIES = wk_cfg_pkg::SUPP_ENTRIES,
    parameter int unsigned SUPP_DECAY   = wk_cfg_pkg::SUPP_DECAY,
    parameter int unsigned PFB_ENTRIES  = wk_cfg_pkg::PFB_ENTRIES
) (
    input  logic                             clk_i,                      // clock (ungated)
    input  logic                             rst_ni,                     // async reset, active low
    // Read for the T1 trigger
    input  logic           [     SUPP_W-1:0] q_idx_i,
    output logic                             q_sat_o,
    // Departures of the prefetch buffer in this cycle
    input  logic           [PFB_ENTRIES-1:0] dep_used_i,
    input  logic           [PFB_ENTRIES-1:0] dep_unused_i,
    input  wk_btbpf_supp_t                   supp_i      [PFB_ENTRIES],
    // Status
    output logic                             unused_o,                   // an unused departure
    output logic                             wr_o,                       // a training write
    output logic                             age_o                       // an aging step
);

  localparam int unsigned DecayW = $clog2(SUPP_DECAY + 1);
  localparam logic [1:0] CtrSat = 2'd3;

  if ((SUPP_ENTRIES < 16) || (SUPP_ENTRIES > 1024) ||
      ((SUPP_ENTRIES & (SUPP_ENTRIES - 1)) != 0) || (SUPP_ENTRIES != wk_cfg_pkg::SUPP_ENTRIES))
  begin : g_bad_entries
    $error("wk_btbpf_supp: SUPP_ENTRIES must be a power of two from 16 to 1024, as in wk_cfg_pkg");
  end
  if ((SUPP_DECAY < 1) || (SUPP_DECAY > 65535)) begin : g_bad_decay
    $error("wk_btbpf_supp: SUPP_DECAY must be from 1 to 65535");
  end

  logic [1:0] ctr_q[SUPP_ENTRIES];

  assign q_sat_o = ctr_q[q_idx_i] == CtrSat;

  // ---- Training: one write per cycle, an untrain before a train, the lowest entry first.
  // The departures come late in the cycle: each kind's lowest entry is a fixed-priority grant
  // (a parallel prefix, wk_arb_fixed), and the written index an AND-OR of the granted
  // entry's index, so that no chain over the entries follows them.
  logic [PFB_ENTRIES-1:0] used_v;
  logic [PFB_ENTRIES-1:0] unused_v;
  logic [PFB_ENTRIES-1:0] used_gnt;
  logic [PFB_ENTRIES-1:0] unused_gnt;
  logic [PFB_ENTRIES-1:0] wr_sel;
  logic                   untrain;
  logic [     SUPP_W-1:0] wr_idx;

  for (genvar i = 0; i < PFB_ENTRIES; i++) begin : g_dep
    assign used_v[i]   = dep_used_i[i] && supp_i[i].sval;
    assign unused_v[i] = dep_unused_i[i] && supp_i[i].sval;
  end

  wk_arb_fixed #(
      .N(PFB_ENTRIES)
  ) u_used_gnt (
      .req_i(used_v),
      .gnt_o(used_gnt)
  );

  wk_arb_fixed #(
      .N(PFB_ENTRIES)
  ) u_unused_gnt (
      .req_i(unused_v),
      .gnt_o(unused_gnt)
  );

  assign untrain = |used_v;
  assign wr_o    = untrain || (|unused_v);
  assign wr_sel  = untrain ? used_gnt : unused_gnt;

  always_comb begin
    wr_idx = '0;
    for (int unsigned i = 0; i < PFB_ENTRIES; i++) begin
      wr_idx = wr_idx | (wr_sel[i] ? supp_i[i].sidx : '0);
    end
  end

  assign unused_o = |dep_unused_i;

  // ---- Aging: the interval count and the pointer
  logic [DecayW-1:0] interval_q;
  logic [SUPP_W-1:0] age_ptr_q;

  assign age_o = interval_q == DecayW'(SUPP_DECAY - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
      age_ptr_q  <= '0;
    end else if (age_o) begin
      interval_q <= '0;
      age_ptr_q  <= age_ptr_q + SUPP_W'(1);
    end else begin
      interval_q <= interval_q + DecayW'(1);
    end
  end

  // ---- Counters
  for (genvar e = 0; e < SUPP_ENTRIES; e++) begin : g_ctr
    logic train_sel;
    logic age_sel;
    assign train_sel = wr_o && (wr_idx == SUPP_W'(e));
    assign age_sel   = age_o && (age_ptr_q == SUPP_W'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctr_q[e] <= '0;
      end else if (train_sel) begin
        if (untrain) ctr_q[e] <= '0;
        else if (ctr_q[e] != CtrSat) ctr_q[e] <= ctr_q[e] + 2'd1;
      end else if (age_sel && (ctr_q[e] != '0)) begin
        ctr_q[e] <= ctr_q[e] - 2'd1;
      end
    end
  end

endmodule
