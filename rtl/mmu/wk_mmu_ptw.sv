// wk_mmu_ptw: one Sv39 page-table walker (doc/mmu.rst, Walks). IDLE takes a request (valid,
// ready = idle) with its start level and table pointer and its requester mask. Per
// level: CHK checks the PTE address against PMP (S privilege, 8-byte read); DREQ offers the
// read to the D-cache (valid/ready), DRSP takes its outcome two cycles after the grant: the PTE,
// or a read of memory over the AXI walk port (REQ valid/ready, RSP), or an offer again (at once,
// with the other synonym set, or after the cache's wake-up). A pointer goes down one level; a
// leaf that needs A (or D for the oldest store) under menvcfg.ADUE, and whose permissions allow the
// access, is updated: UCHK checks PMP write permission, UREQ offers the atomic update, URSP
// takes its result (written: answer; changed: walk again from the start; its line fill failed:
// access fault). ANS offers the answer for one cycle unless the walk is stale (a generation
// advance came since the request was taken). A level-1 pointer is offered to the walk cache
// when it is read. Requests that merge add their requester bit to the mask while the walk is
// running.
module wk_mmu_ptw
  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import wk_dc_pkg::*;
  import wk_dbg_pkg::*;
#(
    parameter int unsigned PMP_REGIONS = wk_cfg_pkg::PMP_REGIONS,
    parameter int unsigned ID = 0  // walker index: its D-cache op ID
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Request
    input  logic                             req_valid_i,
    input  wk_walk_req_t                     req_i,
    input  logic           [      N_REQ-1:0] req_dest_i,
    input  logic           [            1:0] req_level_i,    // 2, or 0 on a walk-cache hit
    input  wk_ppn_t                          req_ptr_i,      // table of the start level
    output logic                             req_ready_o,
    input  logic           [      N_REQ-1:0] merge_i,        // requesters merging this cycle
    // Status for merging
    output logic                             mergeable_o,
    output wk_walk_req_t                     cur_o,
    // Generation advance (satp write or sfence.vma), menvcfg.ADUE and PMP regions
    input  logic                             gen_adv_i,
    input  logic                             adue_i,
    input  wk_pmp_region_t [PMP_REGIONS-1:0] pmp_i,
    // D-cache port: PTE reads and A/D updates, result, wake-up of a waiting op
    output logic                             dc_valid_o,
    output wk_dcw_req_t                      dc_req_o,
    input  logic                             dc_ready_i,
    input  wk_dcw_rsp_t                      dc_rsp_i,
    input  logic                             dc_wake_i,
    // PTE read over AXI (a D-cache miss)
    output logic                             rd_valid_o,
    output wk_paddr_t                        rd_paddr_o,
    input  logic                             rd_ready_i,
    input  logic                             rsp_valid_i,
    input  wk_dev_rsp_t                      rsp_i,
    // Walk cache fill (level-1 pointer)
    output logic                             wc_fill_o,
    output wk_ppn_t                          wc_fill_ptr_o,
    // Answer
    output logic                             ans_valid_o,
    output wk_walk_ans_t                     ans_o,
    output logic                             busy_o
);

  if (ID >= DCW_N) begin : g_bad_id
    $error("wk_mmu_ptw: ID must be below DCW_N");
  end

  typedef enum logic [3:0] {
    ST_IDLE = 4'd0,
    ST_CHK  = 4'd1,  // PMP check of the PTE read
    ST_DREQ = 4'd2,  // D-cache read offered
    ST_DRSP = 4'd3,  // D-cache outcome awaited
    ST_WAIT = 4'd4,  // D-cache op waits for the wake-up
    ST_REQ  = 4'd5,  // AXI read offered
    ST_RSP  = 4'd6,  // AXI response awaited
    ST_UCHK = 4'd7,  // PMP write check of the A/D update
    ST_UREQ = 4'd8,  // A/D update offered
    ST_URSP = 4'd9,  // A/D update result awaited
    ST_ANS  = 4'd10
  } state_e;

  // PTE fields
  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteG = 5;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  localparam int unsigned PtePpnLsb = 10;
  localparam int unsigned SynBit = PAGE_OFF_W;  // VA[12], the D-cache synonym bit

  state_e                        state_q;
  wk_walk_req_t                  cur_q;
  logic         [     N_REQ-1:0] dest_q;
  logic                          stale_q;  // a generation advance came during this walk
  logic         [           1:0] level_q;
  wk_ppn_t                       ptr_q;
  logic         [           1:0] start_level_q;  // where a walk starts again
  wk_ppn_t                       start_ptr_q;
  logic                          g_q;  // a pointer on the path was global
  logic                          syn_flip_q;  // the PTE's line is in the other synonym set
  logic                          upd_q;  // the op waiting in ST_WAIT is the A/D update
  wk_xlen_t                      pte_q;  // the leaf to update, as read
  wk_walk_ans_t                  ans_q;

  // ---------------------------------------------------------------------------------------
  // PTE address and its PMP check (read, or write for the A/D update)
  // ---------------------------------------------------------------------------------------
  logic         [VPN_PART_W-1:0] vpn_part;
  wk_paddr_t                     pte_addr;
  logic                          pmp_ok;
  logic                          pte_ok;  // PMP passes and the PTE is not in the DM window

  always_comb begin
    case (level_q)
      2'd2:    vpn_part = cur_q.vpn[26:18];
      2'd1:    vpn_part = cur_q.vpn[17:9];
      default: vpn_part = cur_q.vpn[8:0];
    endcase
  end
  assign pte_addr = {ptr_q, vpn_part, 3'b000};

  wk_pmp_check #(
      .REGIONS(PMP_REGIONS)
  ) u_pmp (
      .region_i(pmp_i),
      .paddr_i (pte_addr),
      .size_i  (2'd3),
      .kind_i  ((state_q == ST_UCHK) ? ACC_STORE : ACC_LOAD),
      .priv_i  (PRIV_S),
      .ok_o    (pmp_ok)
  );
  // The Debug Module's window is reached only by fetches, loads and stores in debug mode: a PTE
  // there is an access fault of the walk, like a PMP refusal.
  assign pte_ok = pmp_ok && !dbg_window(pte_addr[PADDR_W-1:DBG_WIN_OFF_W]);

  // ---------------------------------------------------------------------------------------
  // PTE checks (privileged specification, virtual address translation process)
  // ---------------------------------------------------------------------------------------
  wk_xlen_t pte;
  logic     pte_take;  // a PTE arrived (D-cache data or AXI response)
  logic     pte_err;
  logic     pte_invalid;
  logic     pte_leaf;
  logic     pte_misaligned;
  logic     ptr_bad;
  wk_ppn_t  pte_ppn;
  logic     perm_ok;  // the leaf grants the access that missed (A and D aside)
  logic     upd_need;  // ... and needs A, or D for a store, set by the walker

  assign pte = (state_q == ST_RSP) ? rsp_i.rdata : dc_rsp_i.data;
  assign pte_take = ((state_q == ST_RSP) && rsp_valid_i)
      || ((state_q == ST_DRSP) && dc_rsp_i.valid && (dc_rsp_i.outcome == DCW_DATA));
  assign pte_err = (state_q == ST_RSP) && rsp_i.err;
  assign pte_ppn = pte[PtePpnLsb+:PPN_W];
  assign pte_invalid = !pte[PteV] || (!pte[PteR] && pte[PteW]) || (pte[63:54] != '0);
  assign pte_leaf = pte[PteR] || pte[PteX];
  assign pte_misaligned = ((level_q == 2'd2) && (pte_ppn[17:0] != '0))
      || ((level_q == 2'd1) && (pte_ppn[8:0] != '0));
  // D, A and U are reserved in a pointer; a pointer at level 0 is a fault.
  assign ptr_bad = (level_q == 2'd0) || pte[PteD] || pte[PteA] || pte[PteU];

  // The permission rules of the TLB lookup (doc/mmu.rst), so that A is never set for an access
  // that faults on its permissions.
  always_comb begin
    logic u_ok;
    if (cur_q.priv == PRIV_U) u_ok = pte[PteU];
    else u_ok = !pte[PteU] || (cur_q.sum && (cur_q.kind != ACC_FETCH));
    case (cur_q.kind)
      ACC_FETCH: perm_ok = pte[PteX];
      ACC_LOAD:  perm_ok = pte[PteR] || (cur_q.mxr && pte[PteX]);
      default:   perm_ok = pte[PteW];
    endcase
    perm_ok = perm_ok && u_ok;
  end

  logic rsp_down;  // a valid pointer: go down one level
  logic rsp_fault;  // a page fault (or an access fault on a bus error)

  assign rsp_down  = !pte_err && !pte_invalid && !pte_leaf && !ptr_bad;
  assign rsp_fault = pte_err || pte_invalid || !pte_leaf || pte_misaligned;
  assign upd_need  = adue_i && !rsp_fault && perm_ok && (!pte[PteA] || (cur_q.exact && !pte[PteD]));

  // ---------------------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------------------
  logic         ans_load;  // ans_q takes ans_d
  logic         ans_fault;
  logic         ans_access;
  logic         ans_upd;  // the access fault ends an A/D update
  wk_walk_ans_t ans_d;

  always_comb begin
    ans_d = '0;
    ans_d.entry.vpn = cur_q.vpn;
    ans_d.entry.asid = cur_q.asid;
    ans_d.fault = ans_fault;
    ans_d.access = ans_access;
    ans_d.upd = ans_upd;
    ans_d.req = cur_q;
    ans_d.entry.g = g_q || pte[PteG];
    ans_d.entry.size = wk_pg_size_e'(level_q);
    ans_d.entry.ppn = pte_ppn;
    ans_d.entry.r = pte[PteR];
    ans_d.entry.w = pte[PteW];
    ans_d.entry.x = pte[PteX];
    ans_d.entry.u = pte[PteU];
    ans_d.entry.a = pte[PteA];
    ans_d.entry.d = pte[PteD];
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic req_take;
  logic stale;
  logic dc_rsp;  // the D-cache answered this walker's op
  wk_dcw_out_e dc_out;
  state_e state_d;

  assign req_ready_o = (state_q == ST_IDLE);
  assign req_take = req_valid_i && req_ready_o;
  assign stale = stale_q || gen_adv_i;
  assign dc_rsp = dc_rsp_i.valid && ((state_q == ST_DRSP) || (state_q == ST_URSP));
  assign dc_out = dc_rsp_i.outcome;

  // After a PTE: down one level, update, or answer (a stale walk stops: ANS answers nothing).
  function automatic state_e after_pte(logic down, logic upd, logic is_stale);
    if (is_stale) return ST_ANS;
    if (down) return ST_CHK;
    if (upd) return ST_UCHK;
    return ST_ANS;
  endfunction

  always_comb begin
    state_d    = state_q;
    ans_load   = 1'b0;
    ans_fault  = 1'b0;
    ans_access = 1'b0;
    ans_upd    = 1'b0;
    case (state_q)
      ST_IDLE: if (req_take) state_d = ST_CHK;
      ST_CHK: begin
        if (stale) state_d = ST_ANS;
        else if (!pte_ok) begin
          state_d    = ST_ANS;
          ans_load   = 1'b1;
          ans_fault  = 1'b1;
          ans_access = 1'b1;
        end else state_d = ST_DREQ;
      end
      ST_DREQ: if (dc_ready_i) state_d = ST_DRSP;
      ST_DRSP: begin
        if (dc_rsp) begin
          case (dc_out)
            DCW_DATA: begin
              state_d   = after_pte(rsp_down, upd_need, stale);
              ans_load  = !rsp_down && !upd_need;
              ans_fault = rsp_fault;
            end
            DCW_MEM:  state_d = stale ? ST_ANS : ST_REQ;
            DCW_WAIT: state_d = stale ? ST_ANS : (dc_wake_i ? ST_DREQ : ST_WAIT);
            DCW_FAULT: begin
              state_d    = ST_ANS;
              ans_load   = 1'b1;
              ans_fault  = 1'b1;
              ans_access = 1'b1;
            end
            default:  state_d = stale ? ST_ANS : ST_DREQ;  // DCW_RETRY, DCW_ALIAS
          endcase
        end
      end
      ST_WAIT: begin
        if (stale) state_d = ST_ANS;
        else if (dc_wake_i) state_d = upd_q ? ST_UREQ : ST_DREQ;
      end
      ST_REQ:  if (rd_ready_i) state_d = ST_RSP;
      ST_RSP: begin
        if (rsp_valid_i) begin
          state_d    = after_pte(rsp_down, upd_need, stale);
          ans_load   = !rsp_down && !upd_need;
          ans_fault  = rsp_fault;
          ans_access = pte_err;
        end
      end
      ST_UCHK: begin
        if (stale) state_d = ST_ANS;
        else if (!pte_ok) begin
          state_d    = ST_ANS;
          ans_load   = 1'b1;
          ans_fault  = 1'b1;
          ans_access = 1'b1;
          ans_upd    = 1'b1;
        end else state_d = ST_UREQ;
      end
      ST_UREQ: if (dc_ready_i) state_d = ST_URSP;
      ST_URSP: begin
        if (dc_rsp) begin
          case (dc_out)
            DCW_DONE: begin
              state_d  = ST_ANS;
              ans_load = 1'b1;
            end
            DCW_CHANGED: state_d = stale ? ST_ANS : ST_CHK;
            DCW_WAIT: state_d = stale ? ST_ANS : (dc_wake_i ? ST_UREQ : ST_WAIT);
            // The line fill the update waited for failed (SLVERR or DECERR), nothing was
            // written: an access fault of the access that missed, as a failing PTE read.
            DCW_FAULT: begin
              state_d    = ST_ANS;
              ans_load   = 1'b1;
              ans_fault  = 1'b1;
              ans_access = 1'b1;
              ans_upd    = 1'b1;
            end
            default: state_d = stale ? ST_ANS : ST_UREQ;  // DCW_RETRY
          endcase
        end
      end
      ST_ANS:  state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
  end

  // rd_valid_q is state_q == ST_REQ in a flop of its own: a core reset, asserted
  // asynchronously, lowers it and cannot make the compare pass through ST_REQ (ST_UCHK losing
  // one bit first) toward the bus interface, which runs on across the reset.
  logic rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      rd_valid_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      rd_valid_q <= (state_d == ST_REQ);
    end
  end

  // Walk registers: the level and table pointer advance on a pointer and go back to the start
  // when the update finds the PTE changed; the synonym flip is kept per PTE.
  logic down_take;
  logic restart;

  assign down_take = pte_take && rsp_down && !stale;
  assign restart   = dc_rsp && (state_q == ST_URSP) && (dc_out == DCW_CHANGED);

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      cur_q         <= req_i;
      level_q       <= req_level_i;
      ptr_q         <= req_ptr_i;
      start_level_q <= req_level_i;
      start_ptr_q   <= req_ptr_i;
      g_q           <= 1'b0;
    end else if (down_take) begin
      level_q <= level_q - 2'd1;
      ptr_q   <= pte_ppn;
      g_q     <= g_q || pte[PteG];
    end else if (restart) begin
      level_q <= start_level_q;
      ptr_q   <= start_ptr_q;
      g_q     <= 1'b0;
    end
    if (pte_take) pte_q <= pte;
    if (ans_load) ans_q <= ans_d;
  end

  // Stale flag: a generation advance in any cycle from the one that takes the request to the
  // answer makes the walk stale, however many advances follow; only taking the next request
  // clears it (an advance in that cycle makes the new walk stale at once). The walker's clock
  // runs in all these cycles: mmu_pmu_busy_o is high from the L2 TLB lookup that allocates the
  // walk until the walker is idle again. Timing: one flop into the OR with gen_adv_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (req_take) begin
      stale_q <= gen_adv_i;
    end else if (gen_adv_i) begin
      stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_flip_q <= 1'b0;
      upd_q      <= 1'b0;
    end else begin
      if (state_d == ST_CHK) syn_flip_q <= 1'b0;
      else if (dc_rsp && (dc_out == DCW_ALIAS)) syn_flip_q <= !syn_flip_q;
      if (dc_rsp && (dc_out == DCW_WAIT)) upd_q <= (state_q == ST_URSP);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_q <= '0;
    end else if (req_take) begin
      dest_q <= req_dest_i;
    end else if (state_q == ST_IDLE) begin
      dest_q <= '0;
    end else begin
      dest_q <= dest_q | merge_i;
    end
  end

  // D-cache op: the PTE read, or the update of the leaf as read (A, and D for a store).
  assign dc_valid_o = (state_q == ST_DREQ) || (state_q == ST_UREQ);
  always_comb begin
    dc_req_o       = '0;
    dc_req_o.kind  = (state_q == ST_UREQ) ? DCW_AD : DCW_RD;
    dc_req_o.id    = DCW_ID_W'(ID);
    dc_req_o.paddr = pte_addr;
    dc_req_o.syn   = pte_addr[SynBit] ^ syn_flip_q;
    dc_req_o.pte   = pte_q;
    dc_req_o.set_d = cur_q.exact;
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_paddr_o = pte_addr;

  assign wc_fill_o = down_take && (level_q == 2'd1);
  assign wc_fill_ptr_o = pte_ppn;

  assign mergeable_o = (state_q != ST_IDLE) && (state_q != ST_ANS) && !stale;
  assign cur_o = cur_q;

  always_comb begin
    ans_o = ans_q;
    ans_o.dest = dest_q;
  end
  assign ans_valid_o = (state_q == ST_ANS) && !stale;
  assign busy_o = (state_q != ST_IDLE);

  logic unused_pte;
  assign unused_pte = ^pte[9:8];

endmodule
