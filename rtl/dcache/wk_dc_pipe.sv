// wk_dc_pipe: access pipeline of the L1 data cache: M2 slot arbitration (M1), the M2 array
// access, the M3 compare (own set and alias set), outcome, allocation and state updates, the
// M4 AMO stage and the write buffer; beside the slot, the install's tag-write cycle, the
// presence probe of a prefetch MSHR in an idle M2 cycle, and the stream prefetcher's direct
// MSHR allocation. One access per cycle; fixed priority eviction, urgent probe, clean read,
// walker op, LSU (walk_ready_o and lsu_dc_req_gnt_o from registered state only). An LSU access
// granted in cycle t has its physical address and kill in t+1 (M2) and its response in t+2
// (M3); a walker op likewise, physically addressed, with its result on walk_rsp_o. Evictions
// and clean reads wait until no store write or AMO is in M2 to M4 or the write buffer. An
// install writes its tag in any cycle whose tag read is not to the same RAM word. The write
// buffer writes one word when its bank is free (wk_dc_data) and then pulses dc_lsu_done_o (a
// walker's A/D word answers on walk_rsp_o instead).
module wk_dc_pipe
  import wk_pkg::*;
  import wk_dc_pkg::*;
#(
    parameter  int unsigned SETS   = DC_SETS,
    parameter  int unsigned WAYS   = wk_cfg_pkg::DCACHE_WAYS,
    parameter  int unsigned MSHRS  = wk_cfg_pkg::DCACHE_MSHRS,
    parameter  int unsigned TAG_W  = 44,
    localparam int unsigned SetW   = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WayW   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned IdxW   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned LineAW = PADDR_W - LINE_OFF_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // LSU access
    input  logic                                lsu_dc_req_valid_i,
    input  wk_dc_req_t                          lsu_dc_req_i,
    output logic                                lsu_dc_req_gnt_o,
    input  wk_paddr_t                           lsu_dc_paddr_m2_i,
    input  logic                                lsu_dc_kill_m2_i,
    output wk_dc_rsp_t                          dc_lsu_rsp_m3_o,
    output logic        [      63:0]            dc_lsu_rdata_m3_o,
    output logic        [      63:0]            dc_lsu_fbdata_m3_o,
    output wk_dc_done_t                         dc_lsu_done_o,
    output logic                                miss_evt_o,
    output logic                                pf_hit_evt_o,
    output logic                                busy_o,
    // Page-table walkers: PTE read and A/D update ops (valid/ready), results per walker ID
    input  logic                                walk_valid_i,
    input  wk_dcw_req_t                         walk_req_i,
    output logic                                walk_ready_o,
    output wk_dcw_rsp_t [ DCW_N-1:0]            walk_rsp_o,
    // Tag array and state (wk_dc_tag)
    output logic                                tag_req_o,
    output logic        [  SetW-1:0]            tag_set_o,
    output logic                                tag_we_o,
    output logic        [  SetW-1:0]            tag_wset_o,
    output logic        [  WayW-1:0]            tag_way_o,
    output logic        [ TAG_W-1:0]            tag_wdata_o,
    input  logic        [  WAYS-1:0][TAG_W-1:0] tag_rdata_i,
    input  logic        [  WAYS-1:0][TAG_W-1:0] tag_alias_rdata_i,
    output logic        [  SetW-1:0]            st_set_o,
    input  logic        [  WAYS-1:0]            st_valid_i,
    input  logic        [  WAYS-1:0]            st_dirty_i,
    input  logic        [  WAYS-1:0]            st_pf_i,
    input  logic        [  WAYS-1:0]            st_alias_valid_i,
    output logic        [  WAYS-1:0]            victim_reserved_o,
    input  logic        [  WayW-1:0]            victim_way_i,
    input  logic                                victim_valid_i,
    input  logic        [  WayW-1:0]            pf_victim_way_i,
    input  logic                                pf_victim_valid_i,
    input  logic                                pf_victim_dirty_i,
    output logic                                valid_set_o,
    output logic        [  SetW-1:0]            valid_set_set_o,
    output logic        [  WayW-1:0]            valid_set_way_o,
    output logic                                valid_clr_o,
    output logic        [  SetW-1:0]            valid_clr_set_o,
    output logic        [  WayW-1:0]            valid_clr_way_o,
    output logic                                dirty_set_o,
    output logic        [  SetW-1:0]            dirty_set_set_o,
    output logic        [  WayW-1:0]            dirty_set_way_o,
    output logic                                dirty_clr_o,
    output logic        [  SetW-1:0]            dirty_clr_set_o,
    output logic        [  WayW-1:0]            dirty_clr_way_o,
    output logic                                touch_a_o,
    output logic        [  SetW-1:0]            touch_a_set_o,
    output logic        [  WayW-1:0]            touch_a_way_o,
    output logic                                touch_b_o,
    output logic        [  SetW-1:0]            touch_b_set_o,
    output logic        [  WayW-1:0]            touch_b_way_o,
    output logic                                pf_set_o,
    output logic                                pf_clr_o,
    output logic        [  SetW-1:0]            pf_clr_set_o,
    output logic        [  WayW-1:0]            pf_clr_way_o,
    // Data array (wk_dc_data)
    output logic                                rd_valid_o,
    output logic                                rd_line_o,
    output logic        [  SetW-1:0]            rd_set_o,
    output logic        [       2:0]            rd_word_o,
    output logic        [  WayW-1:0]            rd_way_o,
    input  logic                                rd_preempt_i,
    input  logic        [       7:0][     63:0] bank_rdata_i,
    output logic                                wb_valid_o,
    output logic        [  SetW-1:0]            wb_set_o,
    output logic        [  WayW-1:0]            wb_way_o,
    output logic        [       2:0]            wb_word_o,
    output logic        [      63:0]            wb_data_o,
    input  logic                                wb_go_i,
    // MSHRs (wk_dc_mshr)
    output logic        [LineAW-1:0]            m3_line_o,
    output logic        [  SetW-1:0]            m3_set_o,
    output logic        [       1:0]            m3_beat_o,
    output logic                                m3_word_o,
    input  logic        [ MSHRS-1:0]            m3_match_i,
    input  logic        [  IdxW-1:0]            m3_match_idx_i,
    input  logic                                m3_beat_arrived_i,
    input  logic                                m3_beat_err_i,
    input  logic                                m3_line_ok_i,
    input  logic        [      63:0]            m3_fb_word_i,
    input  logic        [  WAYS-1:0]            m3_reserved_i,
    input  logic                                m3_pf_i,
    output logic                                m3_claim_o,
    input  logic                                m3_chk_i,
    input  logic                                m3_drop_i,
    output logic                                m3_set_chk_o,
    output logic                                m3_set_drop_o,
    input  logic                                pf_match_i,
    input  logic                                mshr_free_i,
    input  logic                                mshr_free2_i,
    input  logic        [  IdxW-1:0]            mshr_free_idx_i,
    output logic                                alloc_o,
    output logic        [LineAW-1:0]            alloc_line_o,
    output logic        [  SetW-1:0]            alloc_set_o,
    output logic                                alloc_chk_o,
    output logic        [       5:0]            alloc_crit_o,
    output logic        [  WayW-1:0]            alloc_way_o,
    output logic                                alloc_vneed_o,
    output logic                                alloc_priv_o,
    output logic                                alloc_alias_o,
    output logic        [  WayW-1:0]            alloc_alias_way_o,
    output logic                                alloc_wbb_o,
    output logic                                alloc_pf_o,
    input  logic                                inst_req_i,
    input  logic        [  SetW-1:0]            inst_set_i,
    input  logic        [  WayW-1:0]            inst_way_i,
    input  logic        [ TAG_W-1:0]            inst_tag_i,
    output logic                                inst_go_o,
    input  logic                                inst_pf_i,
    input  logic                                probe_req_i,
    input  logic                                probe_urgent_i,
    input  logic        [  IdxW-1:0]            probe_idx_i,
    input  logic        [  SetW-1:0]            probe_set_i,
    input  logic        [ TAG_W-1:0]            probe_tag_i,
    output logic                                probe_issue_o,
    output logic                                probe_done_o,
    output logic        [  IdxW-1:0]            probe_done_idx_o,
    output logic                                probe_present_o,
    input  logic                                evict_req_i,
    input  logic        [  IdxW-1:0]            evict_idx_i,
    input  logic        [  SetW-1:0]            evict_set_i,
    input  logic        [  WayW-1:0]            evict_way_i,
    input  logic                                evict_check_i,
    input  logic        [ TAG_W-1:0]            evict_tag_i,
    output logic                                evict_gnt_o,
    output logic                                evict_done_o,
    output logic        [  IdxW-1:0]            evict_done_idx_o,
    output logic                                evict_retry_o,
    // Clean engine (wk_dc_clean)
    input  logic                                clean_req_i,
    input  logic        [  SetW-1:0]            clean_set_i,
    input  logic        [  WayW-1:0]            clean_way_i,
    output logic                                clean_gnt_o,
    output logic                                clean_done_o,
    // Stream prefetcher (wk_dc_pf): line offer, taken by a direct allocation; demand training
    input  logic                                pf_req_i,
    input  logic        [ TAG_W-1:0]            pf_tag_i,
    input  logic        [  SetW-1:0]            pf_set_i,
    input  logic        [       5:0]            pf_crit_i,
    input  logic                                pf_priv_i,
    input  logic                                pf_wbb_hit_i,        // the write-back buffer has it
    output logic        [LineAW-1:0]            pf_line_o,
    output logic                                pf_take_o,           // allocated, or held already
    output logic                                dm_valid_o,          // M3 demand access to a line
    output logic                                dm_new_o,            // ... no MSHR held the line
    output logic        [LineAW-1:0]            dm_line_o,
    output logic                                dm_syn_o,            // ... its synonym bit
    output logic                                dm_priv_o,
    output logic                                dm_wait_o,           // a demand miss waits
    // Write-back buffer (wk_dc_wbb)
    input  logic                                wbb_free_i,
    output logic                                wbb_push_o,
    output logic        [LineAW-1:0]            wbb_push_line_o,
    output logic        [LINE_W-1:0]            wbb_push_data_o,
    output logic        [LineAW-1:0]            wbb_dup_line_o,
    input  logic                                wbb_dup_i
);

  localparam int unsigned TagLsb = PADDR_W - TAG_W;
  localparam int unsigned LowW = TagLsb - LINE_OFF_W;  // physical set bits below the tag

  typedef enum logic [2:0] {
    PO_LSU   = 3'd0,
    PO_PROBE = 3'd1,  // presence probe of an unchecked prefetch MSHR (tags only)
    PO_EVICT = 3'd2,
    PO_CLEAN = 3'd3,
    PO_WALK  = 3'd4   // PTE read or A/D update of a page-table walker
  } pipe_op_e;

  // Set-index bit of the synonym bit VA[12] (unused without synonym bits)
  localparam int unsigned SynW = (SetW + LINE_OFF_W > PAGE_OFF_W) ? 1 : 0;
  localparam int unsigned SynBit = (SynW > 0) ? (PAGE_OFF_W - LINE_OFF_W) : 0;

  // ---- M1: slot arbitration
  logic m2_valid_q;
  pipe_op_e m2_op_q;
  wk_dc_req_t m2_req_q;
  logic [SetW-1:0] m2_set_q;
  logic [WayW-1:0] m2_way_q;
  logic [IdxW-1:0] m2_mshr_q;
  logic m2_check_q;
  logic [TAG_W-1:0] m2_tag_q;
  logic m2_squash_q;
  logic [DCW_ID_W-1:0] m2_walk_id_q;
  logic m2_walk_d_q;

  logic m3_valid_q;
  pipe_op_e m3_op_q;
  wk_dc_req_t m3_req_q;
  logic [SetW-1:0] m3_set_q;
  logic [WayW-1:0] m3_way_q;
  logic [IdxW-1:0] m3_mshr_q;
  logic m3_check_q;
  logic [TAG_W-1:0] m3_tag_q;
  wk_paddr_t m3_pa_q;
  logic m3_preempt_q;
  logic m3_squash_q;
  logic [DCW_ID_W-1:0] m3_walk_id_q;
  logic m3_walk_d_q;

  logic m4_valid_q;
  logic [SetW-1:0] m4_set_q;
  logic [WayW-1:0] m4_way_q;
  logic [2:0] m4_word_q;
  wk_xlen_t m4_old_q;
  wk_xlen_t m4_operand_q;
  wk_op_e m4_op_q;
  logic m4_wordop_q;
  logic m4_hi_q;
  logic m4_walk_q;  // an A/D update of a walker: compare and set instead of the AMO ALU
  logic [DCW_ID_W-1:0] m4_walk_id_q;
  logic m4_walk_d_q;

  logic wb_valid_q;
  logic [SetW-1:0] wb_set_q;
  logic [WayW-1:0] wb_way_q;
  logic [2:0] wb_word_q;
  logic [63:0] wb_data_q;
  logic wb_atomic_q;
  logic [SQ_IDX_W-1:0] wb_sq_idx_q;
  logic wb_walk_q;  // the word is a walker's A/D update: no done pulse to the LSU
  logic [DCW_ID_W-1:0] wb_walk_id_q;

  function automatic logic is_write(pipe_op_e op, wk_dc_kind_e kind);
    return ((op == PO_LSU) && ((kind == DC_STWRITE) || (kind == DC_AMO)))
        || ((op == PO_WALK) && (kind == DC_AMO));
  endfunction

  logic m3_stwrite_fail;  // a store write in M3 is not accepted
  logic writes_pending;
  logic line_op_busy;
  logic evict_ok;
  logic gnt_evict;
  logic gnt_probe;
  logic gnt_clean;
  logic gnt_walk;
  logic gnt_lsu;
  logic probe_bubble;  // the probe reads the tags in a cycle without an M2 op

  assign writes_pending = (m2_valid_q && is_write(
      m2_op_q, m2_req_q.kind
  )) || (m3_valid_q && is_write(
      m3_op_q, m3_req_q.kind
  )) || m4_valid_q || wb_valid_q;
  assign line_op_busy = (m2_valid_q && (m2_op_q == PO_EVICT || m2_op_q == PO_CLEAN))
      || (m3_valid_q && (m3_op_q == PO_EVICT || m3_op_q == PO_CLEAN));
  assign evict_ok = !writes_pending && !line_op_busy && wbb_free_i;

  // A probe reads the tags in a cycle without an M2 op, so it takes no slot; one whose line
  // has arrived (its install waits for it) takes the slot above the LSU if no such cycle came.
  // (An eviction granted in the same cycle goes first: one op of an MSHR at a time.)
  assign gnt_evict = evict_req_i && evict_ok;
  assign probe_bubble = probe_req_i && !m2_valid_q && !gnt_evict;
  assign gnt_probe = !gnt_evict && probe_urgent_i && !probe_bubble;
  assign gnt_clean = !gnt_evict && !probe_urgent_i && clean_req_i && evict_ok;
  // A walker op comes after the internal ops and before the LSU (doc/dcache.rst, Walker port:
  // a walker has one op in flight, so the two walkers take at most two slots in three).
  assign walk_ready_o = !(evict_req_i && evict_ok) && !probe_urgent_i && !(clean_req_i && evict_ok);
  assign gnt_walk = walk_ready_o && walk_valid_i;
  assign lsu_dc_req_gnt_o = walk_ready_o && !walk_valid_i;
  assign gnt_lsu = lsu_dc_req_gnt_o && lsu_dc_req_valid_i;

  assign evict_gnt_o = gnt_evict;
  assign clean_gnt_o = gnt_clean;
  assign probe_issue_o = probe_bubble || gnt_probe;

  // ---- M2 register
  logic m2_load;
  assign m2_load = gnt_evict || gnt_probe || gnt_clean || gnt_walk || gnt_lsu;

  // A walker op: its set from the physical address with the requested synonym bit, its tag and
  // offset from the physical address (rebuilt at M3), an 8-byte access.
  wk_dc_req_t            walk_dreq;
  logic       [SetW-1:0] walk_set;

  always_comb begin
    walk_set = walk_req_i.paddr[LINE_OFF_W+:SetW];
    if (SynW > 0) walk_set[SynBit] = walk_req_i.syn;
    walk_dreq       = '0;
    walk_dreq.kind  = (walk_req_i.kind == DCW_AD) ? DC_AMO : DC_LOAD;
    walk_dreq.vidx  = {walk_set, walk_req_i.paddr[LINE_OFF_W-1:0]};
    walk_dreq.size  = 2'd3;
    walk_dreq.wdata = walk_req_i.pte;
    walk_dreq.priv  = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
      m2_op_q <= PO_LSU;
      m2_squash_q <= 1'b0;
    end else begin
      m2_valid_q  <= m2_load;
      // a store write granted while an older one is refused at M3 is refused too
      m2_squash_q <= gnt_lsu && (lsu_dc_req_i.kind == DC_STWRITE) && m3_stwrite_fail;
      if (gnt_evict) m2_op_q <= PO_EVICT;
      else if (gnt_probe) m2_op_q <= PO_PROBE;
      else if (gnt_clean) m2_op_q <= PO_CLEAN;
      else if (gnt_walk) m2_op_q <= PO_WALK;
      else m2_op_q <= PO_LSU;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_load) begin
      m2_req_q     <= gnt_walk ? walk_dreq : lsu_dc_req_i;
      m2_check_q   <= gnt_evict && evict_check_i;
      m2_walk_id_q <= walk_req_i.id;
      m2_walk_d_q  <= walk_req_i.set_d;
      if (gnt_probe) begin
        m2_set_q  <= probe_set_i;
        m2_way_q  <= '0;
        m2_mshr_q <= probe_idx_i;
        m2_tag_q  <= probe_tag_i;
      end else if (gnt_evict) begin
        m2_set_q  <= evict_set_i;
        m2_way_q  <= evict_way_i;
        m2_mshr_q <= evict_idx_i;
        m2_tag_q  <= evict_tag_i;
      end else if (gnt_clean) begin
        m2_set_q  <= clean_set_i;
        m2_way_q  <= clean_way_i;
        m2_mshr_q <= '0;
        m2_tag_q  <= '0;
      end else if (gnt_walk) begin
        m2_set_q  <= walk_set;
        m2_way_q  <= '0;
        m2_mshr_q <= '0;
        m2_tag_q  <= walk_req_i.paddr[PADDR_W-1:TagLsb];
      end else begin
        m2_set_q  <= lsu_dc_req_i.vidx[DC_VIDX_W-1:LINE_OFF_W];
        m2_way_q  <= '0;
        m2_mshr_q <= '0;
        m2_tag_q  <= '0;
      end
    end
  end

  // ---- M2: array access
  logic m2_lsu;
  logic m2_lsu_reads;
  logic m2_line;
  logic m2_walk;

  assign m2_lsu = m2_valid_q && (m2_op_q == PO_LSU);
  assign m2_walk = m2_valid_q && (m2_op_q == PO_WALK);
  assign m2_lsu_reads = m2_lsu && (m2_req_q.kind != DC_STPROBE);
  assign m2_line = m2_valid_q && (m2_op_q == PO_EVICT || m2_op_q == PO_CLEAN);

  // Tag read of the cycle: the M2 op, else a presence probe in the idle cycle
  assign tag_req_o = m2_valid_q || probe_bubble;
  assign tag_set_o = m2_valid_q ? m2_set_q : probe_set_i;

  assign rd_valid_o = m2_lsu_reads || m2_walk || m2_line;
  assign rd_line_o = m2_line;
  assign rd_set_o = m2_set_q;
  assign rd_word_o = m2_req_q.vidx[5:3];
  assign rd_way_o = m2_way_q;

  // ---- Install: its own tag-write cycle. It writes the tag, sets valid, makes the way most
  // recent and frees its MSHR, all at this edge, in any cycle whose tag read is not to the same
  // RAM word (the set, or with a synonym bit its alias set, which shares the word address):
  // the read then returns the tag as the valid bits at its M3 say, old or new, without relying
  // on the RAM's read-during-write behaviour. Its way is invalid, so its dirty bit is already
  // clear. A line that a prefetch brought and no demand access has used is marked prefetched.
  logic [SetW-1:0] inst_word_set;
  logic [SetW-1:0] read_word_set;

  always_comb begin
    inst_word_set = inst_set_i;
    read_word_set = tag_set_o;
    if (SynW > 0) begin
      inst_word_set[SynBit] = 1'b0;
      read_word_set[SynBit] = 1'b0;
    end
  end

  assign inst_go_o = inst_req_i && !(tag_req_o && (read_word_set == inst_word_set));
  assign tag_we_o = inst_go_o;
  assign tag_wset_o = inst_set_i;
  assign tag_way_o = inst_way_i;
  assign tag_wdata_o = inst_tag_i;
  assign valid_set_o = inst_go_o;
  assign pf_set_o = inst_pf_i;
  assign valid_set_set_o = inst_set_i;
  assign valid_set_way_o = inst_way_i;
  assign touch_b_o = inst_go_o;
  assign touch_b_set_o = inst_set_i;
  assign touch_b_way_o = inst_way_i;

  // ---- M3 register
  // A walker op's physical address: its tag, the set bits below the tag, its offset
  function automatic wk_paddr_t walk_paddr(logic [TAG_W-1:0] tag, logic [SetW-1:0] set,
                                           logic [LINE_OFF_W-1:0] off);
    logic [PADDR_W-1:0] r;
    r = '0;
    r[PADDR_W-1:TagLsb] = tag;
    for (int unsigned i = 0; i < LowW; i++) r[LINE_OFF_W+i] = set[i];
    r[LINE_OFF_W-1:0] = off;
    return r;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m3_valid_q <= 1'b0;
      m3_op_q <= PO_LSU;
      m3_preempt_q <= 1'b0;
      m3_squash_q <= 1'b0;
    end else begin
      m3_valid_q <= (m2_valid_q && !(m2_lsu && lsu_dc_kill_m2_i)) || probe_bubble;
      m3_op_q <= probe_bubble ? PO_PROBE : m2_op_q;
      m3_preempt_q <= rd_preempt_i;
      // a store write behind one that is not accepted is not accepted either
      m3_squash_q <= m2_lsu && (m2_req_q.kind == DC_STWRITE) && (m3_stwrite_fail || m2_squash_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_valid_q) begin
      m3_req_q <= m2_req_q;
      m3_set_q <= m2_set_q;
      m3_way_q <= m2_way_q;
      m3_mshr_q <= m2_mshr_q;
      m3_check_q <= m2_check_q;
      m3_tag_q <= m2_tag_q;
      m3_walk_id_q <= m2_walk_id_q;
      m3_walk_d_q <= m2_walk_d_q;
      m3_pa_q <= m2_walk ? walk_paddr(
          m2_tag_q, m2_set_q, m2_req_q.vidx[LINE_OFF_W-1:0]
      ) : lsu_dc_paddr_m2_i;
    end else if (probe_bubble) begin
      m3_set_q   <= probe_set_i;
      m3_mshr_q  <= probe_idx_i;
      m3_check_q <= 1'b0;
      m3_tag_q   <= probe_tag_i;
    end
  end

  // ---- M3: compare and way select
  logic             m3_lsu;
  logic             m3_probe;
  logic [TAG_W-1:0] cmp_tag;
  logic [ WAYS-1:0] tag_eq;
  logic [ WAYS-1:0] hit_vec;
  logic             hit;
  logic [ WayW-1:0] hit_way;
  logic [ WAYS-1:0] alias_vec;
  logic             alias_hit;
  logic [ WayW-1:0] alias_way;
  logic [      2:0] word;
  logic [     63:0] rdata;

  assign m3_lsu = m3_valid_q && (m3_op_q == PO_LSU);
  assign m3_probe = m3_valid_q && (m3_op_q == PO_PROBE);
  assign cmp_tag = (m3_op_q == PO_LSU || m3_op_q == PO_WALK) ? m3_pa_q[PADDR_W-1:TagLsb] : m3_tag_q;
  assign word = m3_req_q.vidx[5:3];
  assign st_set_o = m3_set_q;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      tag_eq[w]  = (tag_rdata_i[w] == cmp_tag);
      hit_vec[w] = st_valid_i[w] && tag_eq[w];
    end
  end

  assign hit = |hit_vec;

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (hit_vec[w]) hit_way = WayW'(w);
    end
  end

  // The alias set (other synonym bit) read in the same M2 cycle: a valid way there with the
  // same tag is the one other place the physical line can be.
  always_comb begin
    alias_vec = '0;
    alias_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      alias_vec[w] = (SynW > 0) && st_alias_valid_i[w] && (tag_alias_rdata_i[w] == cmp_tag);
      if (alias_vec[w]) alias_way = WayW'(w);
    end
  end

  assign alias_hit = |alias_vec;

  // Bank b holds word k of way b^k: rotate the hit vector into eight bank selects.
  always_comb begin
    rdata = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      logic [2:0] rel;
      rel = 3'(b) ^ word;
      if ((rel >> WayW) == 3'd0 && hit_vec[rel[WayW-1:0]]) rdata = rdata | bank_rdata_i[b];
    end
  end

  assign dc_lsu_rdata_m3_o  = rdata;
  assign dc_lsu_fbdata_m3_o = m3_fb_word_i;

  // ---- M3: outcome of an LSU access. A matching MSHR that a prefetch allocated may still be
  // unchecked: its line was not yet shown absent from the arrays. This access's tag read shows
  // it: absent from its set and the alias set, the MSHR becomes checked and serves the access
  // as any MSHR; found in its set (the access hits there) or in the alias set, the MSHR is
  // dropped. An access never waits for a dropped MSHR, or for one whose line sits in the alias
  // set: it is answered DC_RETRY and offered again (the MSHR frees once its beats are in).
  logic                      m3_match;
  logic                      m3_match_bad;  // an MSHR holds the line but may not serve it
  logic                      m3_alloc;
  logic                      accept_ok;
  logic                      alloc;
  logic                      write_hit;
  wk_dc_outcome_e            outcome;
  logic           [IdxW-1:0] rsp_mshr;
  logic                      m3_walk;
  logic                      walk_alloc;  // a walker's A/D update allocates an MSHR
  logic                      walk_full;  // ... finds no free MSHR
  logic                      walk_ad_hit;  // ... hits and is accepted: compared and set at M4

  assign m3_line_o = m3_pa_q[PADDR_W-1:LINE_OFF_W];
  assign m3_set_o = m3_set_q;
  assign m3_beat_o = m3_pa_q[5:4];
  assign m3_word_o = m3_pa_q[3];
  assign m3_walk = m3_valid_q && (m3_op_q == PO_WALK);
  assign m3_match = |m3_match_i;
  assign m3_match_bad = m3_match && (m3_drop_i || (!m3_chk_i && alias_hit));
  assign victim_reserved_o = m3_reserved_i;
  assign accept_ok = (!wb_valid_q || wb_go_i) && !m4_valid_q;

  always_comb begin
    outcome = DC_RETRY;
    rsp_mshr = m3_match_idx_i;
    alloc = 1'b0;
    write_hit = 1'b0;
    case (m3_req_q.kind)
      DC_LOAD: begin
        if (m3_preempt_q) outcome = DC_RETRY;
        else if (hit) outcome = DC_HIT;
        else if (m3_match_bad) outcome = DC_RETRY;
        else if (m3_match) begin
          if (!m3_beat_arrived_i) outcome = DC_MISS;
          else if (m3_beat_err_i) outcome = DC_FAULT;
          else outcome = DC_FILLBUF;
        end else if (mshr_free_i) begin
          outcome = DC_MISS;
          alloc   = 1'b1;
        end else outcome = DC_FULL;
      end
      DC_STPROBE: begin
        if (hit) outcome = DC_HIT;
        else if (m3_match_bad) outcome = DC_RETRY;
        else if (m3_match && m3_line_ok_i) outcome = DC_HIT;
        else if (m3_match) outcome = DC_MISS;
        else if (mshr_free_i) begin
          outcome = DC_MISS;
          alloc   = 1'b1;
        end else outcome = DC_FULL;
      end
      default: begin  // DC_STWRITE, DC_AMO
        if (m3_preempt_q || m3_squash_q) outcome = DC_RETRY;
        else if (hit) begin
          if (accept_ok) begin
            outcome   = DC_HIT;
            write_hit = 1'b1;
          end else outcome = DC_RETRY;
        end else if (m3_match_bad) outcome = DC_RETRY;
        else if (m3_match) outcome = DC_MISS;
        else if (mshr_free_i) begin
          outcome = DC_MISS;
          alloc   = 1'b1;
        end else outcome = DC_FULL;
      end
    endcase
    if (alloc) rsp_mshr = mshr_free_idx_i;
  end

  // The tag compare is valid whatever the outcome (a preempted or squashed access read its
  // tags all the same); a walker op's compare decides as well as an LSU access's.
  assign m3_set_chk_o = (m3_lsu || m3_walk) && m3_match && !m3_chk_i && !m3_drop_i && !hit
      && !alias_hit;
  assign m3_set_drop_o = (m3_lsu || m3_walk) && m3_match && !m3_chk_i && (hit || alias_hit);

  // ---- M3: result of a presence probe
  assign probe_done_o = m3_probe;
  assign probe_done_idx_o = m3_mshr_q;
  assign probe_present_o = hit || alias_hit;

  // ---- Direct allocation by the stream prefetcher, in the M3 cycle, without a pipeline op.
  // The offer (registered in wk_dc_pf) is taken when an MSHR already holds its line (the
  // stream moves on), or when it is allocated: a free MSHR, but the last free one only while
  // no demand miss waits for an MSHR (dm_wait_q: from a demand access answered DC_FULL until
  // the next demand allocation, or until an MSHR has been free for DmKeep cycles without one);
  // and not in a cycle where M3 allocates (one allocation port; the demand wins), evicts or
  // cleans (the push of a line and its valid clear must precede the allocation's checks), or
  // holds a store write or AMO (its dirty bit, set at this edge, must be seen by the victim
  // choice). The MSHR is unchecked: its line read goes out at once, the presence check follows.
  // A clean valid victim is invalidated at the allocation, as at M3.
  logic pf_mshr_ok;
  logic pf_block;
  logic pf_alloc;
  logic pf_victim_drop;
  logic m3_victim_drop;
  logic dm_wait_q;

  // The prefetch's line: its tag, then the set bits below the tag
  if (LowW > 0) begin : g_pf_low
    assign pf_line_o = {pf_tag_i, pf_set_i[LowW-1:0]};
  end else begin : g_pf_nolow
    assign pf_line_o = pf_tag_i;
  end
  assign pf_mshr_ok = mshr_free_i && (mshr_free2_i || !dm_wait_q);
  assign pf_block = m3_valid_q && ((m3_op_q == PO_EVICT) || (m3_op_q == PO_CLEAN) || is_write(
      m3_op_q, m3_req_q.kind
  ));
  // A walker's A/D allocation is a demand allocation (alias and write-back checks at M3).
  assign m3_alloc = (m3_lsu && alloc) || walk_alloc;
  assign pf_alloc = pf_req_i && !pf_match_i && pf_mshr_ok && !pf_block && !m3_alloc;
  assign pf_take_o = pf_req_i && (pf_match_i || pf_alloc);
  assign dm_wait_o = dm_wait_q;

  localparam int unsigned DmKeep = 8;  // the LSU offers a refused access again within it
  logic [3:0] dm_keep_q;  // cycles an MSHR has been free while dm_wait_q

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dm_wait_q <= 1'b0;
      dm_keep_q <= '0;
    end else if (m3_alloc) begin
      dm_wait_q <= 1'b0;
      dm_keep_q <= '0;
    end else if ((m3_lsu && outcome == DC_FULL) || walk_full) begin
      dm_wait_q <= 1'b1;
      dm_keep_q <= '0;
    end else if (dm_wait_q && mshr_free_i) begin
      dm_wait_q <= (dm_keep_q != 4'(DmKeep - 1));
      dm_keep_q <= dm_keep_q + 4'd1;
    end
  end

  assign dc_lsu_rsp_m3_o.valid = m3_lsu;
  assign dc_lsu_rsp_m3_o.outcome = outcome;
  assign dc_lsu_rsp_m3_o.mshr = DCACHE_MSHR_W'(rsp_mshr);

  assign m3_stwrite_fail = m3_lsu && (m3_req_q.kind == DC_STWRITE) && !write_hit;

  // A demand allocation knows at M3 whether the alias set holds the line (the MSHR evicts that
  // copy first) and whether the write-back buffer holds it (the MSHR copies it from there):
  // only with neither does the MSHR present its line read in the next cycle. No other op can
  // put the line into the alias set or the write-back buffer while the MSHR holds it: only its
  // MSHR installs the line, and the alias copy, which is not there, is the only source of a
  // push of the line. A prefetch allocation checks the write-back buffer directly; its alias
  // check is the presence check above.
  assign alloc_o = m3_alloc || pf_alloc;
  assign alloc_line_o = m3_alloc ? m3_line_o : pf_line_o;
  assign alloc_set_o = m3_alloc ? m3_set_q : pf_set_i;
  assign alloc_chk_o = m3_alloc;
  assign alloc_crit_o = m3_alloc ? m3_pa_q[5:0] : pf_crit_i;
  assign alloc_way_o = m3_alloc ? victim_way_i : pf_victim_way_i;
  // A clean victim is invalidated at the allocation (no accepted write can dirty it later: an
  // accepted write sets the dirty bit at its own M3, before this one, and a write behind this
  // access sees the way invalid at its M3); only a dirty victim needs the eviction op.
  assign alloc_vneed_o = m3_alloc ? (victim_valid_i && st_dirty_i[victim_way_i])
                                  : (pf_victim_valid_i && pf_victim_dirty_i);
  assign m3_victim_drop = m3_alloc && victim_valid_i && !st_dirty_i[victim_way_i];
  assign pf_victim_drop = pf_alloc && pf_victim_valid_i && !pf_victim_dirty_i;
  assign alloc_priv_o = m3_alloc ? m3_req_q.priv : pf_priv_i;
  assign alloc_alias_o = m3_alloc && alias_hit;
  assign alloc_alias_way_o = alias_way;
  assign alloc_wbb_o = m3_alloc ? wbb_dup_i : pf_wbb_hit_i;
  assign alloc_pf_o = pf_alloc;
  assign miss_evt_o = m3_lsu && alloc;

  // Pseudo-LRU: an LSU hit makes its way most recent.
  assign touch_a_o = m3_lsu && hit && (outcome == DC_HIT);
  assign touch_a_set_o = m3_set_q;
  assign touch_a_way_o = hit_way;

  // ---- M3: use of prefetched lines and training of the prefetcher. The first demand access
  // to a line a prefetch brought (a hit on a way marked prefetched, or a match on an MSHR that
  // a prefetch allocated and no demand access has matched yet) counts EVT_DC_PF_HIT and clears
  // the mark. Loads and store probes that miss the cache, or hit a prefetched line, train it.
  logic dm_kind;
  logic dm_pf_way;
  logic dm_pf_mshr;

  assign dm_kind = (m3_req_q.kind == DC_LOAD) || (m3_req_q.kind == DC_STPROBE);
  assign dm_pf_way = m3_lsu && hit && (outcome == DC_HIT) && st_pf_i[hit_way];
  assign dm_pf_mshr = m3_lsu && !hit && m3_match && m3_pf_i && (outcome != DC_RETRY);
  assign pf_clr_o = dm_pf_way;
  assign pf_clr_set_o = m3_set_q;
  assign pf_clr_way_o = hit_way;
  assign m3_claim_o = dm_pf_mshr;
  assign pf_hit_evt_o = dm_pf_way || dm_pf_mshr;

  assign dm_valid_o = m3_lsu && dm_kind && (outcome != DC_RETRY) && (!hit || st_pf_i[hit_way]);
  assign dm_new_o = !hit && !m3_match;
  assign dm_line_o = m3_line_o;
  assign dm_syn_o = (SynW > 0) ? m3_set_q[SynBit] : 1'b0;
  assign dm_priv_o = m3_req_q.priv;

  // ---- M3: evictions and clean reads
  logic              m3_evict;
  logic              m3_clean;
  logic              line_valid;
  logic              line_dirty;
  logic              tag_ok;
  logic [LINE_W-1:0] line_data;
  logic [LineAW-1:0] victim_line;
  logic              push_need;

  assign m3_evict = m3_valid_q && (m3_op_q == PO_EVICT);
  assign m3_clean = m3_valid_q && (m3_op_q == PO_CLEAN);
  assign line_valid = st_valid_i[m3_way_q];
  assign line_dirty = st_dirty_i[m3_way_q];
  assign tag_ok = !m3_check_q || tag_eq[m3_way_q];

  if (LowW > 0) begin : g_low
    assign victim_line = {tag_rdata_i[m3_way_q], m3_set_q[LowW-1:0]};
  end else begin : g_nolow
    assign victim_line = tag_rdata_i[m3_way_q];
  end

  // Word j of way w is in bank j^w.
  always_comb begin
    for (int unsigned j = 0; j < 8; j++) begin
      line_data[64*j+:64] = bank_rdata_i[3'(j)^3'(m3_way_q)];
    end
  end

  assign push_need = (m3_evict || m3_clean) && line_valid && line_dirty && tag_ok;
  // The duplicate check serves the line of an eviction or clean read, else the access's line.
  assign wbb_dup_line_o = (m3_op_q == PO_EVICT || m3_op_q == PO_CLEAN) ? victim_line : m3_line_o;
  assign wbb_push_o = push_need && !wbb_dup_i;
  assign wbb_push_line_o = victim_line;
  assign wbb_push_data_o = line_data;

  // One valid clear per cycle: an eviction, or the clean victim of an allocation (M3 or
  // prefetch; a prefetch allocation never comes with an M3 eviction or allocation).
  assign valid_clr_o = (m3_evict && line_valid && tag_ok && !(line_dirty && wbb_dup_i))
      || m3_victim_drop || pf_victim_drop;
  assign valid_clr_set_o = pf_victim_drop ? pf_set_i : m3_set_q;
  assign valid_clr_way_o = m3_evict ? m3_way_q : (m3_victim_drop ? victim_way_i : pf_victim_way_i);

  assign evict_done_o = m3_evict;
  assign evict_done_idx_o = m3_mshr_q;
  assign evict_retry_o = push_need && wbb_dup_i;
  assign clean_done_o = m3_clean;


  // ---- Dirty bits: set by an accepted write, cleared by an eviction or clean read
  assign dirty_set_o = (m3_lsu && write_hit) || walk_ad_hit;
  assign dirty_set_set_o = m3_set_q;
  assign dirty_set_way_o = hit_way;
  assign dirty_clr_o = wbb_push_o;
  assign dirty_clr_set_o = m3_set_q;
  assign dirty_clr_way_o = m3_way_q;

  // ---- M3: store merge and AMO operands
  logic        wb_same_word;
  logic [63:0] base_word;
  logic [63:0] merged;
  logic [63:0] be_mask;
  logic        wb_load_st;

  assign wb_same_word = wb_valid_q && (wb_set_q == m3_set_q) && (wb_way_q == hit_way)
      && (wb_word_q == word);
  assign base_word = wb_same_word ? wb_data_q : rdata;

  always_comb begin
    for (int unsigned i = 0; i < 8; i++) be_mask[8*i+:8] = {8{m3_req_q.be[i]}};
  end

  assign merged = (base_word & ~be_mask) | (m3_req_q.wdata & be_mask);
  assign wb_load_st = m3_lsu && write_hit && (m3_req_q.kind == DC_STWRITE);

  // ---- M3: outcome of a walker op. A PTE read sees the data array with the write buffer's
  // word merged (every accepted write), and never an AMO still in M4 (retry); a line that an
  // MSHR holds is served from its line buffer once the beat has arrived (stores to it wait for
  // the install, so the buffer is current); a line in the write-back buffer waits for its
  // write response, so memory is never read while it is stale. An MSHR that may not serve the
  // line (a dropped prefetch MSHR, or an unchecked one whose line sits in the alias set) is
  // treated as absent: the read is decided by the arrays, the write-back buffer and memory,
  // and never waits for it. An A/D update is an AMO: it hits and is accepted under the AMO
  // rule, or allocates (an alias copy is evicted by the MSHR as for any miss) and waits for the
  // install; with an MSHR that may not serve the line it is offered again (the MSHR frees once
  // its beats are in).
  wk_dcw_out_e walk_outcome;
  wk_xlen_t    walk_data;

  always_comb begin
    walk_outcome = DCW_RETRY;
    walk_data    = base_word;
    walk_alloc   = 1'b0;
    walk_full    = 1'b0;
    walk_ad_hit  = 1'b0;
    if (m3_req_q.kind == DC_LOAD) begin
      if (m3_preempt_q || m4_valid_q) walk_outcome = DCW_RETRY;
      else if (hit) walk_outcome = DCW_DATA;
      else if (m3_match && !m3_match_bad) begin
        walk_data = m3_fb_word_i;
        if (!m3_beat_arrived_i) walk_outcome = DCW_WAIT;
        else if (m3_beat_err_i) walk_outcome = DCW_FAULT;
        else walk_outcome = DCW_DATA;
      end else if (alias_hit) walk_outcome = DCW_ALIAS;
      else if (wbb_dup_i) walk_outcome = DCW_WAIT;
      else walk_outcome = DCW_MEM;
    end else begin
      if (m3_preempt_q) walk_outcome = DCW_RETRY;
      else if (hit) begin
        walk_ad_hit  = m3_walk && accept_ok;
        walk_outcome = DCW_RETRY;
      end else if (m3_match_bad) walk_outcome = DCW_RETRY;
      else if (m3_match) walk_outcome = DCW_WAIT;
      else if (mshr_free_i) begin
        walk_alloc   = m3_walk;
        walk_outcome = DCW_WAIT;
      end else begin
        walk_full    = m3_walk;
        walk_outcome = DCW_WAIT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) m4_valid_q <= 1'b0;
    else m4_valid_q <= (m3_lsu && write_hit && (m3_req_q.kind == DC_AMO)) || walk_ad_hit;
  end

  always_ff @(posedge clk_i) begin
    if ((m3_lsu && write_hit && (m3_req_q.kind == DC_AMO)) || walk_ad_hit) begin
      m4_walk_q <= walk_ad_hit;
      m4_walk_id_q <= m3_walk_id_q;
      m4_walk_d_q <= m3_walk_d_q;
      m4_set_q <= m3_set_q;
      m4_way_q <= hit_way;
      m4_word_q <= word;
      m4_old_q <= base_word;
      m4_operand_q <= m3_req_q.wdata;
      m4_op_q <= m3_req_q.amo_op;
      m4_wordop_q <= (m3_req_q.size == 2'd2);
      m4_hi_q <= m3_req_q.vidx[2];
    end
  end

  // ---- M4: AMO ALU
  wk_xlen_t amo_new;

  wk_dc_amo u_amo (
      .op_i     (m4_op_q),
      .word_i   (m4_wordop_q),
      .hi_i     (m4_hi_q),
      .old_i    (m4_old_q),
      .operand_i(m4_operand_q),
      .new_o    (amo_new)
  );

  // ---- M4: A/D update of a walker: the PTE must still be the value the walk read (the same
  // valid leaf), else nothing is written and the walk starts again.
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  logic     walk_same;
  logic     m4_write;
  wk_xlen_t walk_new;

  assign walk_same = (m4_old_q == m4_operand_q);
  always_comb begin
    walk_new       = m4_old_q;
    walk_new[PteA] = 1'b1;
    if (m4_walk_d_q) walk_new[PteD] = 1'b1;
  end
  assign m4_write = m4_valid_q && (!m4_walk_q || walk_same);

  // ---- Write buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_valid_q <= 1'b0;
    else wb_valid_q <= wb_load_st || m4_write || (wb_valid_q && !wb_go_i);
  end

  always_ff @(posedge clk_i) begin
    if (wb_load_st) begin
      wb_set_q <= m3_set_q;
      wb_way_q <= hit_way;
      wb_word_q <= word;
      wb_data_q <= merged;
      wb_atomic_q <= m3_req_q.atomic;
      wb_sq_idx_q <= m3_req_q.sq_idx;
      wb_walk_q <= 1'b0;
      wb_walk_id_q <= '0;
    end else if (m4_write) begin
      wb_set_q <= m4_set_q;
      wb_way_q <= m4_way_q;
      wb_word_q <= m4_word_q;
      wb_data_q <= m4_walk_q ? walk_new : amo_new;
      wb_atomic_q <= 1'b1;
      wb_sq_idx_q <= '0;
      wb_walk_q <= m4_walk_q;
      wb_walk_id_q <= m4_walk_id_q;
    end
  end

  assign wb_valid_o = wb_valid_q;
  assign wb_set_o = wb_set_q;
  assign wb_way_o = wb_way_q;
  assign wb_word_o = wb_word_q;
  assign wb_data_o = wb_data_q;

  assign dc_lsu_done_o.valid = wb_valid_q && wb_go_i && !wb_walk_q;

  // ---- Walker results, per walker ID (one op of a walker is in flight): M3 outcomes; an
  // update's compare failure at M4; its completion when the write buffer writes the bank, so a
  // walk answers only after every later access sees the new PTE.
  always_comb begin
    for (int unsigned i = 0; i < DCW_N; i++) begin
      walk_rsp_o[i] = '0;
      if (m3_walk && !walk_ad_hit && (m3_walk_id_q == DCW_ID_W'(i))) begin
        walk_rsp_o[i].valid   = 1'b1;
        walk_rsp_o[i].outcome = walk_outcome;
        walk_rsp_o[i].data    = walk_data;
      end else if (m4_valid_q && m4_walk_q && !walk_same && (m4_walk_id_q == DCW_ID_W'(i))) begin
        walk_rsp_o[i].valid   = 1'b1;
        walk_rsp_o[i].outcome = DCW_CHANGED;
        walk_rsp_o[i].data    = m4_old_q;
      end else if (wb_valid_q && wb_go_i && wb_walk_q && (wb_walk_id_q == DCW_ID_W'(i))) begin
        walk_rsp_o[i].valid   = 1'b1;
        walk_rsp_o[i].outcome = DCW_DONE;
        walk_rsp_o[i].data    = wb_data_q;
      end
    end
  end
  assign dc_lsu_done_o.atomic = wb_atomic_q;
  assign dc_lsu_done_o.sq_idx = wb_sq_idx_q;
  assign dc_lsu_done_o.wdata = wb_data_q;

  assign busy_o = m2_valid_q || m3_valid_q || m4_valid_q || wb_valid_q;

endmodule
