// wk_btbpf_supp: suppression table of the L1-BTB prefetcher (doc/btbpf.rst, Bias-aware
// suppression): SUPP_ENTRIES 2-bit saturating counters in flops, indexed by a hash of the
// branch that started a chain. S1 (the departures' cycle): the buffer's departures with a
// valid index and their indices are registered with the aging step of the cycle (every
// SUPP_DECAY cycles, at the aging pointer). S2 (next cycle): one training write, a used
// departure untrains (counter to 0) before an unused one trains (+ 1, saturating), the lowest
// entry of the chosen kind; a training write of the aged counter wins over its decrement;
// the pointer advances. Read: q_sat_o (the counter at q_idx_i is 3), for the trigger in T1,
// from the registers with the pending S2 write forwarded, so that a read sees every event of
// the earlier cycles. Latency: an event in cycle t is read from t + 1 and is in the counters
// from t + 2. No handshake. fence.i and the control bit do not clear the table. Reset:
// counters, pending departures and aging step, pointer and interval count cleared. Status:
// unused_o an unused departure (any index), wr_o a training event, age_o an aging step (S1).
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

  // ---- S1: the departures of the cycle with a valid index (they come late in the cycle) and
  // the departing entries' indices, into the S2 register
  logic [PFB_ENTRIES-1:0] used_v;
  logic [PFB_ENTRIES-1:0] unused_v;

  for (genvar i = 0; i < PFB_ENTRIES; i++) begin : g_dep
    assign used_v[i]   = dep_used_i[i] && supp_i[i].sval;
    assign unused_v[i] = dep_unused_i[i] && supp_i[i].sval;
  end

  assign wr_o     = (|used_v) || (|unused_v);
  assign unused_o = |dep_unused_i;

  // ---- S1 aging step: the interval count; the pointer names the counter of the pending step
  // and advances with its write in S2.
  logic [DecayW-1:0] interval_q;

  assign age_o = interval_q == DecayW'(SUPP_DECAY - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) interval_q <= '0;
    else if (age_o) interval_q <= '0;
    else interval_q <= interval_q + DecayW'(1);
  end

  // ---- S2 register: the pending departures, their indices and the pending aging step
  logic [PFB_ENTRIES-1:0] used_s2_q;
  logic [PFB_ENTRIES-1:0] unused_s2_q;
  logic [     SUPP_W-1:0] sidx_s2_q      [PFB_ENTRIES];
  logic                   age_valid_s2_q;
  logic [     SUPP_W-1:0] age_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_s2_q      <= '0;
      unused_s2_q    <= '0;
      age_valid_s2_q <= 1'b0;
      age_ptr_q      <= '0;
    end else begin
      used_s2_q      <= used_v;
      unused_s2_q    <= unused_v;
      age_valid_s2_q <= age_o;
      if (age_valid_s2_q) age_ptr_q <= age_ptr_q + SUPP_W'(1);
    end
  end

  for (genvar i = 0; i < PFB_ENTRIES; i++) begin : g_sidx
    always_ff @(posedge clk_i) begin
      if (used_v[i] || unused_v[i]) sidx_s2_q[i] <= supp_i[i].sidx;
    end
  end

  // ---- S2 training write: one per cycle, an untrain before a train, the lowest entry first:
  // each kind's lowest entry is a fixed-priority grant (a parallel prefix, wk_arb_fixed), the
  // written index an AND-OR of the granted entry's index.
  logic [PFB_ENTRIES-1:0] used_gnt_s2;
  logic [PFB_ENTRIES-1:0] unused_gnt_s2;
  logic [PFB_ENTRIES-1:0] trn_sel_s2;
  logic                   trn_valid_s2;
  logic                   trn_untrain_s2;
  logic [     SUPP_W-1:0] trn_idx_s2;

  wk_arb_fixed #(
      .N(PFB_ENTRIES)
  ) u_used_gnt (
      .req_i(used_s2_q),
      .gnt_o(used_gnt_s2)
  );

  wk_arb_fixed #(
      .N(PFB_ENTRIES)
  ) u_unused_gnt (
      .req_i(unused_s2_q),
      .gnt_o(unused_gnt_s2)
  );

  assign trn_untrain_s2 = |used_s2_q;
  assign trn_valid_s2   = trn_untrain_s2 || (|unused_s2_q);
  assign trn_sel_s2     = trn_untrain_s2 ? used_gnt_s2 : unused_gnt_s2;

  always_comb begin
    trn_idx_s2 = '0;
    for (int unsigned i = 0; i < PFB_ENTRIES; i++) begin
      trn_idx_s2 = trn_idx_s2 | (trn_sel_s2[i] ? sidx_s2_q[i] : '0);
    end
  end

  // ---- S2 write: index decode and the read-modify-write of the counter; a training write
  // of the aged counter wins over its decrement
  logic [1:0] ctr_q[SUPP_ENTRIES];

  for (genvar e = 0; e < SUPP_ENTRIES; e++) begin : g_ctr
    logic train_sel;
    logic age_sel;
    assign train_sel = trn_valid_s2 && (trn_idx_s2 == SUPP_W'(e));
    assign age_sel   = age_valid_s2_q && (age_ptr_q == SUPP_W'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctr_q[e] <= '0;
      end else if (train_sel) begin
        if (trn_untrain_s2) ctr_q[e] <= '0;
        else if (ctr_q[e] != CtrSat) ctr_q[e] <= ctr_q[e] + 2'd1;
      end else if (age_sel && (ctr_q[e] != '0)) begin
        ctr_q[e] <= ctr_q[e] - 2'd1;
      end
    end
  end

  // ---- Read with the pending S2 write forwarded: a pending training of the read counter
  // saturates it when it is 2 or 3 (untrain: 0) and wins over a pending decrement of it,
  // which leaves it below 3.
  logic [1:0] q_ctr;
  logic       q_trn_hit;
  logic       q_age_hit;

  assign q_ctr     = ctr_q[q_idx_i];
  assign q_trn_hit = trn_valid_s2 && (trn_idx_s2 == q_idx_i);
  assign q_age_hit = age_valid_s2_q && (age_ptr_q == q_idx_i);

  always_comb begin
    if (q_trn_hit) q_sat_o = !trn_untrain_s2 && q_ctr[1];
    else if (q_age_hit) q_sat_o = 1'b0;
    else q_sat_o = q_ctr == CtrSat;
  end

endmodule
