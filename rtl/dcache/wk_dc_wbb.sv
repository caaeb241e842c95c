// wk_dc_wbb: write-back buffer of the L1 data cache: ENTRIES dirty lines on their way to
// memory. A push (eviction or clean read at M3) takes the lowest free entry; the caller checks
// free_o and dup_o first. The lowest unsent entry is presented on the write-back request,
// held (valid/ready) until accepted; the entry stays, and serves misses to its line, until the
// response names it. Lookups are combinational. Lines of valid entries are all different.
module wk_dc_wbb
  import wk_pkg::*;
#(
    parameter int unsigned ENTRIES = wk_cfg_pkg::WBB_ENTRIES,
    localparam int unsigned IdxW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned LineAW = PADDR_W - LINE_OFF_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Push
    input  logic                         push_i,
    input  logic            [LineAW-1:0] push_line_i,
    input  logic            [LINE_W-1:0] push_data_i,
    output logic                         free_o,             // an entry is free
    output logic                         empty_o,            // no entry is valid
    // Duplicate check of the line being pushed (M3)
    input  logic            [LineAW-1:0] dup_line_i,
    output logic                         dup_o,
    // Lookup for a miss (MSHR write-back-buffer check)
    input  logic            [LineAW-1:0] look_line_i,
    output logic                         look_hit_o,
    output logic            [LINE_W-1:0] look_data_o,
    // Presence check of a prefetch allocation's line
    input  logic            [LineAW-1:0] pf_look_line_i,
    output logic                         pf_look_hit_o,
    // Write-back to the bus interface
    output logic                         dc_biu_wr_valid_o,
    input  logic                         dc_biu_wr_ready_i,
    output wk_line_wr_req_t              dc_biu_wr_req_o,
    input  logic                         biu_dc_wr_valid_i,
    input  wk_line_wr_rsp_t              biu_dc_wr_rsp_i
);

  if (ENTRIES < 1 || ENTRIES > 2) begin : g_bad_entries
    $error("wk_dc_wbb: ENTRIES must be 1 or 2 (write IDs of the bus interface)");
  end
  if (IdxW != WBB_IDX_W) begin : g_bad_idx
    $error("wk_dc_wbb: ENTRIES must match WBB_ENTRIES of wk_cfg_pkg (wk_line_wr_req_t.wbb)");
  end

  logic [ENTRIES-1:0]             valid_q;
  logic [ENTRIES-1:0]             sent_q;
  logic [ENTRIES-1:0][LineAW-1:0] line_q;
  logic [ENTRIES-1:0][LINE_W-1:0] data_q;
  logic [ENTRIES-1:0]             push_sel;
  logic                           pres_valid_q;  // a request is presented
  logic [   IdxW-1:0]             pres_idx_q;

  // Lowest free entry
  always_comb begin
    push_sel = '0;
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (!valid_q[e-1]) push_sel = ENTRIES'(1) << (e - 1);
    end
  end

  assign free_o  = ~&valid_q;
  assign empty_o = ~|valid_q;

  always_comb begin
    dup_o = 1'b0;
    look_hit_o = 1'b0;
    pf_look_hit_o = 1'b0;
    look_data_o = data_q[0];
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && line_q[e] == dup_line_i) dup_o = 1'b1;
      if (valid_q[e] && line_q[e] == pf_look_line_i) pf_look_hit_o = 1'b1;
      if (valid_q[e] && line_q[e] == look_line_i) begin
        look_hit_o  = 1'b1;
        look_data_o = data_q[e];
      end
    end
  end

  // Presentation: the lowest valid unsent entry, locked until accepted.
  logic            next_valid;
  logic [IdxW-1:0] next_idx;

  always_comb begin
    next_valid = 1'b0;
    next_idx   = '0;
    for (int unsigned e = ENTRIES; e > 0; e--) begin
      if (valid_q[e-1] && !sent_q[e-1]) begin
        next_valid = 1'b1;
        next_idx   = IdxW'(e - 1);
      end
    end
  end

  assign dc_biu_wr_valid_o = pres_valid_q;
  assign dc_biu_wr_req_o.paddr = {line_q[pres_idx_q], {LINE_OFF_W{1'b0}}};
  assign dc_biu_wr_req_o.wbb = pres_idx_q;
  assign dc_biu_wr_req_o.data = data_q[pres_idx_q];

  // The request's valid is one flop; the entry index and the entries' address and data are
  // flops without reset: a core reset, asserted asynchronously, only lowers the valid, and the
  // bus interface (which runs on across it) still reads the line of a write-back it started
  // until it sees the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pres_valid_q <= 1'b0;
    end else if (!pres_valid_q || dc_biu_wr_ready_i) begin
      // the entry taken at this edge is marked sent below, so it is not chosen again
      pres_valid_q <= next_valid && !(pres_valid_q && next_idx == pres_idx_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!pres_valid_q || dc_biu_wr_ready_i) pres_idx_q <= next_idx;
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic push_here;
    logic rsp_here;
    logic sent_here;
    assign push_here = push_i && push_sel[e];
    assign rsp_here  = biu_dc_wr_valid_i && biu_dc_wr_rsp_i.wbb == IdxW'(e);
    assign sent_here = pres_valid_q && dc_biu_wr_ready_i && pres_idx_q == IdxW'(e);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[e] <= 1'b0;
        sent_q[e]  <= 1'b0;
      end else if (push_here) begin
        valid_q[e] <= 1'b1;
        sent_q[e]  <= 1'b0;
      end else begin
        if (rsp_here) valid_q[e] <= 1'b0;
        if (sent_here) sent_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_here) begin
        line_q[e] <= push_line_i;
        data_q[e] <= push_data_i;
      end
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{biu_dc_wr_rsp_i.err, biu_dc_wr_rsp_i.resp};

endmodule
