// wk_bpu_l2btb: L2-BTB of the prediction unit, L2BTB_WAYS single-port RAMs (wk_ram_1p) of
// one word per set: valid, partial tag, BTB data. Three-cycle lookup: request (a P2 demand
// lookup or a prefetch read), RAM read data registered here, partial-tag compare and lowest-way
// select on those registers (combinational outputs p4_* and pf_rsp_o, two cycles after grant).
// Port use per cycle, by priority: initialization sweep after reset (every way cleared at one
// set per cycle), the oldest queued write when the write queue is full, a write or a prefetch
// read that has waited PORT_WAIT cycles, the P2 lookup (p2_grant_o), the prefetch read
// (pf_gnt_o; pf_req_i holds until granted), the oldest queued write. Victims from the L1-BTB
// enter a four-entry write queue in the cycle they are offered (no handshake; dropped only if
// the queue is full during the sweep); a write goes to its hint way, else to the pseudo-LRU way
// of its set (wk_bpu_l2btb_repl), chosen when it uses the port.
module wk_bpu_l2btb
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned L2BTB_ENTRIES = wk_cfg_pkg::L2BTB_ENTRIES,
    parameter int unsigned L2BTB_WAYS = wk_cfg_pkg::L2BTB_WAYS,
    parameter int unsigned L2BTB_PTAG_W = wk_cfg_pkg::L2BTB_PTAG_W,
    parameter int unsigned PORT_WAIT = 4,  // cycles a write or prefetch waits before it wins
    localparam int unsigned WayW = (L2BTB_WAYS > 1) ? $clog2(L2BTB_WAYS) : 1
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // P2 lookup request
    input logic p2_req_i,  // a P2 block missed the L1-BTB
    input wk_vaddr_t p2_pc_i,  // its start PC
    output logic p2_grant_o,  // the lookup is made in this cycle
    // P3 capture
    input logic p3_capture_i,  // the P3 block's lookup was made: keep its data
    // P4 result
    input wk_vaddr_t p4_pc_i,  // start PC of the P4 block
    output logic p4_hit_o,  // a way matches its partial tag
    output logic [WayW-1:0] p4_way_o,  // lowest matching way
    output wk_bpu_btb_data_t p4_data_o,  // its data
    // Prefetch reads (L1-BTB prefetcher)
    input logic pf_req_i,  // read request, held until granted
    input wk_vaddr_t pf_pc_i,  // block start PC
    output logic pf_gnt_o,  // the read is made in this cycle
    output wk_bpu_pf_l2rsp_t pf_rsp_o,  // answer, two cycles after the grant
    // Victim writes from the L1-BTB
    input logic vict_valid_i,
    input wk_vaddr_t vict_pc_i,
    input wk_bpu_btb_data_t vict_data_i,
    input logic vict_hint_valid_i,  // write into the way it came from
    input logic [WayW-1:0] vict_hint_way_i,
    // Status
    output logic sweep_o,  // initialization sweep running
    output logic vict_drop_o  // a victim was dropped (queue full in sweep)
);

  localparam int unsigned Sets = L2BTB_ENTRIES / L2BTB_WAYS;
  localparam int unsigned SetW = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned QueueDepth = 4;

  if ((L2BTB_WAYS < 1) || ((L2BTB_WAYS & (L2BTB_WAYS - 1)) != 0)) begin : g_bad_ways
    $error("wk_bpu_l2btb: L2BTB_WAYS must be a power of two");
  end
  if (((L2BTB_ENTRIES % L2BTB_WAYS) != 0) || (Sets < 16) || ((Sets & (Sets - 1)) != 0))
  begin : g_bad_entries
    $error("wk_bpu_l2btb: L2BTB_ENTRIES / L2BTB_WAYS must be a power of two, at least 16");
  end
  if ((L2BTB_PTAG_W < FETCH_BLOCK_OFF_W - 1) || (FETCH_BLOCK_OFF_W + SetW + L2BTB_PTAG_W > VADDR_W))
  begin : g_bad_ptag
    $error("wk_bpu_l2btb: L2BTB_PTAG_W must hold the start parcel and fit above the set index");
  end
  if ((PORT_WAIT < 1) || (PORT_WAIT > 15)) begin : g_bad_wait
    $error("wk_bpu_l2btb: PORT_WAIT must be from 1 to 15");
  end
  if (WayW != PF_L2_WAY_W) begin : g_bad_pf_way
    $error("wk_bpu_l2btb: L2BTB_WAYS must match wk_cfg_pkg (prefetcher interface width)");
  end

  typedef logic [SetW-1:0] set_t;
  typedef logic [L2BTB_PTAG_W-1:0] ptag_t;
  typedef logic [WayW-1:0] way_t;

  typedef struct packed {
    logic             valid;
    ptag_t            ptag;
    wk_bpu_btb_data_t data;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  typedef struct packed {
    set_t  set;
    logic  hint_valid;  // write into hint_way, else into the set's pseudo-LRU way
    way_t  hint_way;
    word_t word;
  } wr_t;

  localparam int unsigned WrW = $bits(wr_t);

  function automatic set_t set_of(wk_vaddr_t pc);
    return set_t'(bpu_fold(pc, SetW));
  endfunction

  // Partial tag: the PTAG_W bits above the set index, with the start parcel PC[4:1] XORed into
  // its four high bits. The set index folds PC[4:1] into PC[8:5], so two blocks with the same
  // tag bits and the same fold (0x..4a0 and 0x..482) share a set; the start parcel in the tag
  // keeps them apart, as the L1-BTB's full tag does. In the high bits the parcel only meets
  // tag bits that are equal for every block of one aligned window of 2^(5+SetW+PTAG_W-4) bytes
  // (32 KiB sensor-gateway, 256 KiB edge-application), so no two blocks of such a window alias.
  // Only the tag and start-parcel bits of the PC are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ptag_t ptag_of(wk_vaddr_t pc);
    return pc[FETCH_BLOCK_OFF_W+SetW+:L2BTB_PTAG_W] ^
        (ptag_t'(pc[FETCH_BLOCK_OFF_W-1:1]) << (L2BTB_PTAG_W - FETCH_OFF_W));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Initialization sweep
  logic sweep_q;
  set_t sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweep_q) begin
      sweep_set_q <= sweep_set_q + set_t'(1);
      if (sweep_set_q == set_t'(Sets - 1)) sweep_q <= 1'b0;
    end
  end

  assign sweep_o = sweep_q;

  // ---- Write queue
  wr_t vict_wr;
  logic q_in_ready;
  logic q_out_valid;
  logic q_out_ready;
  wr_t q_out;
  logic q_full;
  logic [$clog2(QueueDepth+1)-1:0] q_count;
  logic q_empty;

  assign vict_wr.set = set_of(vict_pc_i);
  assign vict_wr.hint_valid = vict_hint_valid_i;
  assign vict_wr.hint_way = vict_hint_way_i;
  assign vict_wr.word = '{valid: 1'b1, ptag: ptag_of(vict_pc_i), data: vict_data_i};

  wk_fifo #(
      .WIDTH(WrW),
      .DEPTH(QueueDepth)
  ) u_wr_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (vict_valid_i),
      .in_ready_o (q_in_ready),
      .in_data_i  (vict_wr),
      .out_valid_o(q_out_valid),
      .out_ready_i(q_out_ready),
      .out_data_o (q_out),
      .count_o    (q_count),
      .empty_o    (q_empty),
      .full_o     (q_full)
  );

  assign vict_drop_o = vict_valid_i && !q_in_ready;

  // ---- Port arbitration. The wait counters bound the wait of the write-queue head and of the
  // prefetch read: at PORT_WAIT they win over the demand lookup (a write first).
  localparam int unsigned WaitW = $clog2(PORT_WAIT + 1);

  logic             do_write;
  logic             wr_urgent;
  logic             pf_urgent;
  logic [WaitW-1:0] wr_wait_q;
  logic [WaitW-1:0] pf_wait_q;

  assign wr_urgent = !sweep_q && q_out_valid && (q_full || (wr_wait_q == WaitW'(PORT_WAIT)));
  assign pf_urgent = !sweep_q && !wr_urgent && pf_req_i && (pf_wait_q == WaitW'(PORT_WAIT));
  assign p2_grant_o = !sweep_q && !wr_urgent && !pf_urgent && p2_req_i;
  assign pf_gnt_o = pf_urgent || (!sweep_q && !wr_urgent && pf_req_i && !p2_req_i);
  assign do_write = wr_urgent || (!sweep_q && q_out_valid && !p2_req_i && !pf_req_i);
  assign q_out_ready = do_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q <= '0;
      pf_wait_q <= '0;
    end else begin
      if (do_write || !q_out_valid) wr_wait_q <= '0;
      else if (wr_wait_q != WaitW'(PORT_WAIT)) wr_wait_q <= wr_wait_q + WaitW'(1);
      if (pf_gnt_o || !pf_req_i) pf_wait_q <= '0;
      else if (pf_wait_q != WaitW'(PORT_WAIT)) pf_wait_q <= pf_wait_q + WaitW'(1);
    end
  end

  // ---- Replacement: way of a write without a hint, touched by every hit and write
  way_t wr_lru_way;
  way_t wr_way;
  logic rd_p4_q;  // its data is in p4_word_q: compared in this cycle
  logic pf_p3_q;  // ... and it was a prefetch read
  logic pf_p4_q;
  wk_vaddr_t pf_pc_p3_q;
  wk_vaddr_t pf_pc_p4_q;
  wk_vaddr_t cmp_pc;  // start PC of the block compared in this cycle

  assign wr_way = q_out.hint_valid ? q_out.hint_way : wr_lru_way;

  wk_bpu_l2btb_repl #(
      .SETS(Sets),
      .WAYS(L2BTB_WAYS)
  ) u_repl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vict_set_i   (q_out.set),
      .vict_way_o   (wr_lru_way),
      .touch_a_i    (rd_p4_q && p4_hit_o),
      .touch_a_set_i(set_of(cmp_pc)),
      .touch_a_way_i(p4_way_o),
      .touch_b_i    (do_write),
      .touch_b_set_i(q_out.set),
      .touch_b_way_i(wr_way)
  );

  logic  [L2BTB_WAYS-1:0] ram_req;
  logic                   ram_we;
  set_t                   ram_addr;
  word_t                  ram_wdata;
  word_t                  ram_rdata [L2BTB_WAYS];

  always_comb begin
    ram_we    = 1'b0;
    ram_addr  = set_of(p2_pc_i);
    ram_wdata = q_out.word;
    ram_req   = '0;
    if (sweep_q) begin
      ram_req   = '1;
      ram_we    = 1'b1;
      ram_addr  = sweep_set_q;
      ram_wdata = '0;
    end else if (do_write) begin
      ram_req[wr_way] = 1'b1;
      ram_we          = 1'b1;
      ram_addr        = q_out.set;
    end else if (p2_grant_o) begin
      ram_req = '1;
    end else if (pf_gnt_o) begin
      ram_req  = '1;
      ram_addr = set_of(pf_pc_i);
    end
  end

  for (genvar w = 0; w < L2BTB_WAYS; w++) begin : g_way
    wk_ram_1p #(
        .WIDTH(WordW),
        .DEPTH(Sets)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[w]),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[w])
    );
  end

  // ---- P3: register the read data for the compare in P4
  word_t p4_word_q[L2BTB_WAYS];
  logic  capture;

  assign capture = p3_capture_i || pf_p3_q;

  for (genvar w = 0; w < L2BTB_WAYS; w++) begin : g_capture
    always_ff @(posedge clk_i) begin
      if (capture) p4_word_q[w] <= ram_rdata[w];
    end
  end

  // Read tracking: one read per cycle, so a prefetch and a demand lookup never share a stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_p4_q <= 1'b0;
      pf_p3_q <= 1'b0;
      pf_p4_q <= 1'b0;
    end else begin
      rd_p4_q <= capture;
      pf_p3_q <= pf_gnt_o;
      pf_p4_q <= pf_p3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_gnt_o) pf_pc_p3_q <= pf_pc_i;
    if (pf_p3_q) pf_pc_p4_q <= pf_pc_p3_q;
  end

  assign cmp_pc = pf_p4_q ? pf_pc_p4_q : p4_pc_i;

  // ---- P4: partial-tag compare, lowest way wins
  logic  [L2BTB_WAYS-1:0] p4_match;
  ptag_t                  p4_ptag;

  assign p4_ptag = ptag_of(cmp_pc);

  // The L2-BTB is indexed and tagged by the 32-byte region, so an entry written for a block
  // that starts earlier in the region can hold a branch before this block's start parcel: that
  // branch is not in this block, and the entry does not match.
  for (genvar w = 0; w < L2BTB_WAYS; w++) begin : g_match
    assign p4_match[w] = p4_word_q[w].valid && (p4_word_q[w].data.br_type != BR_NONE) &&
        (p4_word_q[w].ptag == p4_ptag) &&
        (p4_word_q[w].data.br_off >= cmp_pc[FETCH_BLOCK_OFF_W-1:1]);
  end

  wk_prio_enc #(
      .N(L2BTB_WAYS)
  ) u_p4_enc (
      .req_i  (p4_match),
      .idx_o  (p4_way_o),
      .valid_o(p4_hit_o)
  );

  assign p4_data_o = p4_word_q[p4_way_o].data;

  assign pf_rsp_o  = '{valid: pf_p4_q, hit: p4_hit_o, way: p4_way_o, data: p4_data_o};

  // The index and partial tag use slices of the PCs; the queue status is for the checker.
  logic unused_bits;
  assign unused_bits = ^{p4_pc_i, pf_pc_i, cmp_pc, vict_pc_i, q_count, q_empty};

endmodule
