// wk_btbpf_shadow_pb: compressed shadow tag array of the prefetch buffer, one valid bit and
// compressed tag per buffer entry, written at the same edges as the buffer: a reservation
// (rsv_*) sets its entry, clr_i clears the entries the buffer frees or invalidates, flush_i
// (fence.i) clears all (priority flush, reservation, clear).
// NQ queries (q_ctag_i), each answered combinationally from the registers: q_hit_o when a
// valid entry holds that compressed tag. No handshake. Reset: every entry invalid.
module wk_btbpf_shadow_pb
  import wk_bpu_pkg::*;
  import wk_btbpf_pkg::*;
#(
    parameter int unsigned PFB_ENTRIES = wk_cfg_pkg::PFB_ENTRIES,
    parameter int unsigned NQ = 4
) (
    input  logic                             clk_i,           // clock
    input  logic                             rst_ni,          // asynchronous reset, active low
    input  logic                             flush_i,         // fence.i
    // Writes of the buffer
    input  logic                             rsv_i,           // reservation
    input  logic           [   PF_IDX_W-1:0] rsv_idx_i,
    input  wk_btbpf_ctag_t                   rsv_ctag_i,
    input  logic           [PFB_ENTRIES-1:0] clr_i,           // entries freed or invalidated
    // Queries
    input  wk_btbpf_ctag_t                   q_ctag_i  [NQ],
    output logic           [         NQ-1:0] q_hit_o
);

  if (PFB_ENTRIES != wk_cfg_pkg::PFB_ENTRIES) begin : g_bad_entries
    $error("wk_btbpf_shadow_pb: PFB_ENTRIES must match wk_cfg_pkg (entry index width)");
  end

  logic           [PFB_ENTRIES-1:0] valid_q;
  wk_btbpf_ctag_t                   ctag_q  [PFB_ENTRIES];

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      q_hit_o[q] = 1'b0;
      for (int unsigned i = 0; i < PFB_ENTRIES; i++) begin
        if (valid_q[i] && (ctag_q[i] == q_ctag_i[q])) q_hit_o[q] = 1'b1;
      end
    end
  end

  for (genvar i = 0; i < PFB_ENTRIES; i++) begin : g_entry
    logic sel_rsv;
    assign sel_rsv = rsv_i && (rsv_idx_i == PF_IDX_W'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q[i] <= 1'b0;
      else if (flush_i) valid_q[i] <= 1'b0;
      else if (sel_rsv) valid_q[i] <= 1'b1;
      else if (clr_i[i]) valid_q[i] <= 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (sel_rsv) ctag_q[i] <= rsv_ctag_i;
    end
  end

endmodule
