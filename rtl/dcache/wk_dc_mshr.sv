// wk_dc_mshr: miss status holding registers of the L1 data cache, with their line buffers. Each
// MSHR: alias eviction (when M3 found the line in the alias set), write-back-buffer copy (when the
// allocation found it there), line read, victim eviction, fill writes of arrived beats, install; an
// eviction of an MSHR uses the arrays (one op of an MSHR in flight at a time). Allocation: for the
// access in M3, or for the stream prefetcher directly, whose line was checked absent from the
// arrays before (wk_dc_pfchk). An allocation that needs neither the alias eviction nor the copy
// presents its line read from the next cycle. Fill beats (no ready) are captured and reported in
// their arrival cycle; beats copied from the write-back buffer are reported in later cycles without
// a bus beat. Fill writes pick an arrived beat whose two banks are free this cycle (wk_dc_fillsel).
// The install (tag write) goes in a cycle of its own, chosen by the access pipeline. Line read
// requests are valid/ready with the payload locked until accepted.
module wk_dc_mshr
  import wk_pkg::*;
  import wk_dc_pkg::*;
#(
    parameter  int unsigned MSHRS  = wk_cfg_pkg::DCACHE_MSHRS,
    parameter  int unsigned SETS   = DC_SETS,
    parameter  int unsigned WAYS   = wk_cfg_pkg::DCACHE_WAYS,
    parameter  int unsigned TAG_W  = 44,
    parameter  int unsigned SYN_W  = 1,
    localparam int unsigned IdxW   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned SetW   = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WayW   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned LineAW = PADDR_W - LINE_OFF_W
) (
    input logic clk_i,
    input logic rst_ni,
    // Access in M3: match and allocation
    input logic [LineAW-1:0] m3_line_i,
    input logic [SetW-1:0] m3_set_i,
    input logic [1:0] m3_beat_i,
    input logic m3_word_i,  // paddr[3]
    output logic [MSHRS-1:0] m3_match_o,
    output logic [IdxW-1:0] m3_match_idx_o,
    output logic m3_beat_arrived_o,  // of the matching MSHR
    output logic m3_beat_err_o,
    output logic m3_line_ok_o,  // all beats arrived, none in error
    output logic [63:0] m3_fb_word_o,
    output logic [WAYS-1:0] m3_reserved_o,  // victim ways of MSHRs of m3_set_i
    output logic m3_pf_o,  // the matching MSHR is an unclaimed prefetch
    input logic m3_claim_i,  // a demand access matched it: clear the mark
    // Prefetch allocation: line held by an MSHR, ways reserved in its set
    input logic [LineAW-1:0] pf_line_i,
    input logic [SetW-1:0] pf_set_i,
    output logic pf_match_o,
    output logic [WAYS-1:0] pf_reserved_o,
    output logic free_o,  // an MSHR is free
    output logic free2_o,  // at least two MSHRs are free
    output logic [IdxW-1:0] free_idx_o,
    input logic alloc_i,  // allocate free_idx_o, or (alloc_reuse_i) the MSHR installing now
    input logic alloc_reuse_i,  // a prefetch takes the MSHR whose install is at this edge
    input logic [LineAW-1:0] alloc_line_i,
    input logic [SetW-1:0] alloc_set_i,
    input logic [5:0] alloc_crit_i,  // paddr[5:0] of the miss
    input logic [WayW-1:0] alloc_way_i,  // victim way
    input logic alloc_vneed_i,  // the victim way holds a line
    input logic alloc_priv_i,
    input logic alloc_alias_i,  // the alias set holds the line: evict it first
    input logic [WayW-1:0] alloc_alias_way_i,
    input logic alloc_wbb_i,  // the write-back buffer holds the line: copy it
    input logic alloc_pf_i,  // allocated by a prefetch
    // Install (tag write, valid, free) in a cycle chosen by the access pipeline
    output logic inst_req_o,
    output logic [SetW-1:0] inst_set_o,
    output logic [WayW-1:0] inst_way_o,
    output logic [TAG_W-1:0] inst_tag_o,
    input logic inst_go_i,  // the install of inst_idx happens at this edge
    output logic inst_pf_o,  // that install is of an unclaimed prefetch
    // Eviction op (alias copy or victim)
    output logic evict_req_o,
    output logic [IdxW-1:0] evict_idx_o,
    output logic [SetW-1:0] evict_set_o,
    output logic [WayW-1:0] evict_way_o,
    output logic evict_check_o,  // evict only if the tag matches
    output logic [TAG_W-1:0] evict_tag_o,
    input logic evict_gnt_i,
    input logic evict_done_i,  // M3 result
    input logic [IdxW-1:0] evict_done_idx_i,
    input logic evict_retry_i,
    // Write-back-buffer check
    output logic [LineAW-1:0] wbb_look_line_o,
    input logic wbb_look_hit_i,
    input logic [LINE_W-1:0] wbb_look_data_i,
    // Line reads and fill beats
    output logic dc_biu_rd_valid_o,
    input logic dc_biu_rd_ready_i,
    output wk_line_rd_req_t dc_biu_rd_req_o,
    input logic biu_dc_rd_valid_i,
    input wk_line_rd_beat_t biu_dc_rd_beat_i,
    // Fill writes into the data array
    output logic fill_valid_o,
    output logic [SetW-1:0] fill_set_o,
    output logic [WayW-1:0] fill_way_o,
    output logic [1:0] fill_beat_o,
    output logic [127:0] fill_data_o,
    output logic fill_last_o,  // that beat is the last one its line waits for
    input logic fill_go_i,
    input logic [7:0] bank_busy_i,  // banks the M2 read or the write buffer takes
    // Events
    output wk_dc_fill_t fill_evt_o,
    output logic [MSHRS-1:0] mshr_free_o,
    output logic [MSHRS-1:0] mshr_err_o,
    output wk_evt_count_t occ_o,  // number of valid MSHRs
    output logic busy_o
);

  // Set-index bit of the synonym bit VA[12] (unused without synonym bits)
  localparam int unsigned SynBit = (SYN_W > 0) ? (PAGE_OFF_W - LINE_OFF_W) : 0;

  if (MSHRS < 1 || MSHRS > 4 || MSHRS > WAYS) begin : g_bad_mshrs
    $error("wk_dc_mshr: MSHRS must be 1 to 4 and at most WAYS");
  end
  if (SYN_W > 1) begin : g_bad_syn
    $error("wk_dc_mshr: at most one synonym bit is supported");
  end

  typedef enum logic [2:0] {
    PH_ALIAS = 3'd1,  // alias copy found: evict it
    PH_WBB   = 3'd2,  // check the write-back buffer
    PH_REQ   = 3'd3,  // line read to send
    PH_FILL  = 3'd4   // read sent or line copied: beats, fill writes, install
  } mshr_phase_e;

  // ---- State
  logic        [MSHRS-1:0]                    valid_q;
  mshr_phase_e [MSHRS-1:0]                    phase_q;
  logic        [MSHRS-1:0][LineAW-1:0]        line_q;
  logic        [MSHRS-1:0][       5:0]        crit_q;
  logic        [MSHRS-1:0][  SetW-1:0]        set_q;
  logic        [MSHRS-1:0][  WayW-1:0]        way_q;
  logic        [MSHRS-1:0][  WayW-1:0]        alias_way_q;
  logic        [MSHRS-1:0]                    vneed_q;
  logic        [MSHRS-1:0]                    priv_q;
  logic        [MSHRS-1:0]                    pf_q;
  logic        [MSHRS-1:0]                    inflight_q;
  logic        [MSHRS-1:0][       3:0]        arrived_q;
  logic        [MSHRS-1:0][       3:0]        err_q;
  logic        [MSHRS-1:0][       3:0]        written_q;
  logic        [MSHRS-1:0][       3:0]        emit_q;
  logic        [MSHRS-1:0][       3:0][127:0] buf_q;

  // ---- Lookup of the access in M3
  always_comb begin
    m3_match_o = '0;
    m3_reserved_o = '0;
    pf_match_o = 1'b0;
    pf_reserved_o = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      m3_match_o[m] = valid_q[m] && (line_q[m] == m3_line_i);
      if (valid_q[m] && set_q[m] == m3_set_i) m3_reserved_o[way_q[m]] = 1'b1;
      if (valid_q[m] && line_q[m] == pf_line_i) pf_match_o = 1'b1;
      if (valid_q[m] && set_q[m] == pf_set_i) pf_reserved_o[way_q[m]] = 1'b1;
    end
  end

  always_comb begin
    m3_match_idx_o = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (m3_match_o[m]) m3_match_idx_o = IdxW'(m);
    end
  end

  assign m3_pf_o = pf_q[m3_match_idx_o];
  assign m3_beat_arrived_o = arrived_q[m3_match_idx_o][m3_beat_i];
  assign m3_beat_err_o = err_q[m3_match_idx_o][m3_beat_i];
  assign m3_line_ok_o = (arrived_q[m3_match_idx_o] == 4'hF) && (err_q[m3_match_idx_o] == 4'h0);
  assign m3_fb_word_o = m3_word_i ? buf_q[m3_match_idx_o][m3_beat_i][127:64]
                                  : buf_q[m3_match_idx_o][m3_beat_i][63:0];

  always_comb begin
    free_o = 1'b0;
    free_idx_o = '0;
    for (int unsigned m = MSHRS; m > 0; m--) begin
      if (!valid_q[m-1]) begin
        free_o = 1'b1;
        free_idx_o = IdxW'(m - 1);
      end
    end
  end

  // Count of valid MSHRs (at most four: an adder of four bits) and the two-free flag
  always_comb begin
    occ_o = '0;
    for (int unsigned m = 0; m < MSHRS; m++) occ_o = occ_o + wk_evt_count_t'(valid_q[m]);
  end

  assign free2_o = (int'(occ_o) + 2 <= MSHRS);

  // ---- Op requests, lowest MSHR first within each kind
  logic [MSHRS-1:0] inst_cand;
  logic [MSHRS-1:0] alias_cand;
  logic [MSHRS-1:0] victim_cand;
  logic [MSHRS-1:0] errfree_cand;
  logic [ IdxW-1:0] inst_idx;

  for (genvar m = 0; m < MSHRS; m++) begin : g_cand
    logic idle;
    logic done;  // every beat arrived and reported
    assign idle = valid_q[m] && !inflight_q[m];
    assign done = (phase_q[m] == PH_FILL) && (arrived_q[m] == 4'hF) && (emit_q[m] == 4'h0);
    // (not at the edge of the last fill write: the bank arbitration's go would then reach the
    // tag write, the state flops and the free pulse in one cycle)
    assign inst_cand[m] = idle && (phase_q[m] == PH_FILL) && (written_q[m] == 4'hF)
        && (emit_q[m] == 4'h0);
    assign alias_cand[m] = idle && (phase_q[m] == PH_ALIAS);
    assign victim_cand[m] = idle && vneed_q[m]
        && ((phase_q[m] == PH_REQ) || (phase_q[m] == PH_FILL)) && (err_q[m] == 4'h0);
    assign errfree_cand[m] = idle && done && (err_q[m] != 4'h0);
  end

  always_comb begin
    inst_req_o = 1'b0;
    inst_idx = '0;
    evict_req_o = 1'b0;
    evict_idx_o = '0;
    evict_check_o = 1'b0;
    for (int unsigned m = MSHRS; m > 0; m--) begin
      if (inst_cand[m-1]) begin
        inst_req_o = 1'b1;
        inst_idx   = IdxW'(m - 1);
      end
    end
    // alias evictions before victim evictions: they are on the path to the line read
    for (int unsigned m = MSHRS; m > 0; m--) begin
      if (victim_cand[m-1]) begin
        evict_req_o   = 1'b1;
        evict_idx_o   = IdxW'(m - 1);
        evict_check_o = 1'b0;
      end
    end
    for (int unsigned m = MSHRS; m > 0; m--) begin
      if (alias_cand[m-1]) begin
        evict_req_o   = 1'b1;
        evict_idx_o   = IdxW'(m - 1);
        evict_check_o = 1'b1;
      end
    end
  end

  function automatic logic [SetW-1:0] alias_set(logic [SetW-1:0] s);
    logic [SetW-1:0] r;
    r = s;
    if (SYN_W > 0) r[SynBit] = ~s[SynBit];
    return r;
  endfunction

  assign inst_set_o  = set_q[inst_idx];
  assign inst_way_o  = way_q[inst_idx];
  assign inst_tag_o  = line_q[inst_idx][LineAW-1-:TAG_W];
  assign inst_pf_o   = pf_q[inst_idx] && !(m3_claim_i && m3_match_idx_o == inst_idx);
  assign evict_set_o = evict_check_o ? alias_set(set_q[evict_idx_o]) : set_q[evict_idx_o];
  assign evict_way_o = evict_check_o ? alias_way_q[evict_idx_o] : way_q[evict_idx_o];
  assign evict_tag_o = line_q[evict_idx_o][LineAW-1-:TAG_W];

  // ---- Write-back-buffer check: the lowest MSHR in PH_WBB, one per cycle
  logic            wbb_chk;
  logic [IdxW-1:0] wbb_idx;

  always_comb begin
    wbb_chk = 1'b0;
    wbb_idx = '0;
    for (int unsigned m = MSHRS; m > 0; m--) begin
      if (valid_q[m-1] && phase_q[m-1] == PH_WBB) begin
        wbb_chk = 1'b1;
        wbb_idx = IdxW'(m - 1);
      end
    end
  end

  assign wbb_look_line_o = line_q[wbb_idx];

  // ---- Line read request, locked until accepted. An MSHR waiting in PH_REQ goes first; else
  // an allocation that goes straight to PH_REQ is presented from the cycle after it.
  logic            rd_pres_q;
  logic [IdxW-1:0] rd_idx_q;
  logic            rd_next;
  logic [IdxW-1:0] rd_next_idx;
  logic            rd_taken;
  logic            alloc_direct;

  logic [IdxW-1:0] alloc_idx;

  assign alloc_direct = alloc_i && !alloc_alias_i && !alloc_wbb_i;
  assign alloc_idx = alloc_reuse_i ? inst_idx : free_idx_o;

  always_comb begin
    rd_next = 1'b0;
    rd_next_idx = '0;
    for (int unsigned m = MSHRS; m > 0; m--) begin
      if (valid_q[m-1] && phase_q[m-1] == PH_REQ && !(rd_pres_q && rd_idx_q == IdxW'(m - 1))) begin
        rd_next = 1'b1;
        rd_next_idx = IdxW'(m - 1);
      end
    end
  end

  assign rd_taken = rd_pres_q && dc_biu_rd_ready_i;
  assign dc_biu_rd_valid_o = rd_pres_q;
  assign dc_biu_rd_req_o.paddr = {line_q[rd_idx_q], crit_q[rd_idx_q]};
  assign dc_biu_rd_req_o.mshr = 2'(rd_idx_q);
  assign dc_biu_rd_req_o.instr = 1'b0;
  assign dc_biu_rd_req_o.priv = priv_q[rd_idx_q];

  // The request's valid is one flop and its payload is held in flops without reset: a core
  // reset, asserted asynchronously, only lowers the valid, so the bus interface (which runs on
  // across it) samples the whole request or none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pres_q <= 1'b0;
    end else if (!rd_pres_q || dc_biu_rd_ready_i) begin
      rd_pres_q <= rd_next || alloc_direct;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rd_pres_q || dc_biu_rd_ready_i) begin
      rd_idx_q <= rd_next ? rd_next_idx : alloc_idx;
    end
  end

  // ---- Fill writes: one beat per cycle (wk_dc_fillsel), of an MSHR whose victim is evicted
  // and whose line has no error beat
  logic [MSHRS-1:0] can_write;
  logic             fw_valid;
  logic             fw_buf;
  logic [ IdxW-1:0] fw_idx;
  logic [      1:0] fw_beat;

  for (genvar m = 0; m < MSHRS; m++) begin : g_can_write
    assign can_write[m] = valid_q[m] && phase_q[m] == PH_FILL && !vneed_q[m] && err_q[m] == 4'h0;
  end

  wk_dc_fillsel #(
      .MSHRS(MSHRS),
      .WAYS (WAYS)
  ) u_fillsel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .can_write_i(can_write),
      .arrived_i  (arrived_q),
      .written_i  (written_q),
      .way_i      (way_q),
      .bus_valid_i(biu_dc_rd_valid_i),
      .bus_idx_i  (IdxW'(biu_dc_rd_beat_i.mshr)),
      .bus_beat_i (biu_dc_rd_beat_i.beat),
      .bus_err_i  (biu_dc_rd_beat_i.err),
      .bank_busy_i(bank_busy_i),
      .fill_go_i  (fill_go_i),
      .valid_o    (fw_valid),
      .buf_o      (fw_buf),
      .idx_o      (fw_idx),
      .beat_o     (fw_beat),
      .last_o     (fill_last_o)
  );

  assign fill_valid_o = fw_valid;
  assign fill_set_o   = set_q[fw_idx];
  assign fill_way_o   = way_q[fw_idx];
  assign fill_beat_o  = fw_beat;
  assign fill_data_o  = fw_buf ? buf_q[fw_idx][fw_beat] : biu_dc_rd_beat_i.data;

  // ---- Fill events: the bus beat, else one beat copied from the write-back buffer
  logic            bus_beat;
  logic            em_valid;
  logic [IdxW-1:0] em_idx;
  logic [     1:0] em_beat;

  assign bus_beat = biu_dc_rd_valid_i;

  always_comb begin
    em_valid = 1'b0;
    em_idx   = '0;
    em_beat  = '0;
    for (int unsigned m = MSHRS; m > 0; m--) begin
      for (int unsigned j = 4; j > 0; j--) begin
        if (valid_q[m-1] && emit_q[m-1][j-1]) begin
          em_valid = 1'b1;
          em_idx   = IdxW'(m - 1);
          em_beat  = 2'(j - 1);
        end
      end
    end
  end

  always_comb begin
    fill_evt_o.valid = bus_beat || em_valid;
    fill_evt_o.mshr  = bus_beat ? IdxW'(biu_dc_rd_beat_i.mshr) : em_idx;
    fill_evt_o.beat  = bus_beat ? biu_dc_rd_beat_i.beat : em_beat;
    fill_evt_o.data  = bus_beat ? biu_dc_rd_beat_i.data : buf_q[em_idx][em_beat];
    fill_evt_o.err   = bus_beat && biu_dc_rd_beat_i.err;
  end

  // ---- Per-MSHR next state
  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
    logic alloc_here;
    logic inst_free;
    logic err_free;
    logic beat_here;
    logic wbb_here;
    logic gnt_here;
    logic evict_here;

    // (an allocation of the MSHR that installs at this edge takes precedence over its free)
    assign alloc_here = alloc_i && (alloc_idx == IdxW'(m));
    assign inst_free = inst_go_i && (inst_idx == IdxW'(m));
    assign err_free = errfree_cand[m];
    assign beat_here = bus_beat && (IdxW'(biu_dc_rd_beat_i.mshr) == IdxW'(m));
    assign wbb_here = wbb_chk && (wbb_idx == IdxW'(m));
    assign gnt_here = evict_gnt_i && evict_idx_o == IdxW'(m);
    assign evict_here = evict_done_i && (evict_done_idx_i == IdxW'(m));

    assign mshr_free_o[m] = valid_q[m] && (inst_free || err_free);
    assign mshr_err_o[m] = valid_q[m] && err_free;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[m] <= 1'b0;
        phase_q[m] <= PH_WBB;
        pf_q[m] <= 1'b0;
        vneed_q[m] <= 1'b0;
        inflight_q[m] <= 1'b0;
        arrived_q[m] <= '0;
        err_q[m] <= '0;
        written_q[m] <= '0;
        emit_q[m] <= '0;
      end else if (alloc_here) begin
        valid_q[m] <= 1'b1;
        phase_q[m] <= alloc_alias_i ? PH_ALIAS : (alloc_wbb_i ? PH_WBB : PH_REQ);
        pf_q[m] <= alloc_pf_i;
        vneed_q[m] <= alloc_vneed_i;
        inflight_q[m] <= 1'b0;
        arrived_q[m] <= '0;
        err_q[m] <= '0;
        written_q[m] <= '0;
        emit_q[m] <= '0;
      end else begin
        if (inst_free || err_free) valid_q[m] <= 1'b0;
        if (m3_claim_i && m3_match_idx_o == IdxW'(m)) pf_q[m] <= 1'b0;
        // one op in flight: set at its grant, cleared at its M3 result (an install frees)
        if (gnt_here) inflight_q[m] <= 1'b1;
        else if (evict_here) inflight_q[m] <= 1'b0;
        if (evict_done_i && (evict_done_idx_i == IdxW'(m)) && !evict_retry_i) begin
          if (phase_q[m] == PH_ALIAS) phase_q[m] <= PH_WBB;
          else vneed_q[m] <= 1'b0;
        end
        if (wbb_here) begin
          phase_q[m] <= wbb_look_hit_i ? PH_FILL : PH_REQ;
          if (wbb_look_hit_i) begin
            arrived_q[m] <= 4'hF;
            emit_q[m] <= 4'hF;
          end
        end
        if (rd_taken && rd_idx_q == IdxW'(m)) phase_q[m] <= PH_FILL;
        if (beat_here) begin
          arrived_q[m][biu_dc_rd_beat_i.beat] <= 1'b1;
          err_q[m][biu_dc_rd_beat_i.beat] <= biu_dc_rd_beat_i.err;
        end
        if (fill_go_i && fw_idx == IdxW'(m)) written_q[m][fw_beat] <= 1'b1;
        if (!bus_beat && em_valid && em_idx == IdxW'(m)) emit_q[m][em_beat] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[m] <= alloc_line_i;
        crit_q[m] <= alloc_crit_i;
        set_q[m] <= alloc_set_i;
        way_q[m] <= alloc_way_i;
        priv_q[m] <= alloc_priv_i;
        alias_way_q[m] <= alloc_alias_way_i;
      end
    end

    for (genvar j = 0; j < 4; j++) begin : g_beat
      always_ff @(posedge clk_i) begin
        if (wbb_here && wbb_look_hit_i) buf_q[m][j] <= wbb_look_data_i[128*j+:128];
        else if (beat_here && biu_dc_rd_beat_i.beat == 2'(j)) buf_q[m][j] <= biu_dc_rd_beat_i.data;
      end
    end
  end

  assign busy_o = |valid_q;

  logic unused_last;
  assign unused_last = biu_dc_rd_beat_i.last;

endmodule
