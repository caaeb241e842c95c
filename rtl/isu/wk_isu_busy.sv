// wk_isu_busy: busy tables of the integer and FP physical registers, and the readiness of the
// sources of the ops dispatched in this cycle.
// A register is busy from the dispatch of its producer until the producer's wakeup; a
// cancelled load resolution sets its destination busy again. Readiness at dispatch (S1) is
// combinational: the table, bypassed with the wakeups and the load resolution of this cycle,
// and a producer in an older slot of the same group makes the source not ready. Outputs per
// slot and source: the tag (unused and x0 sources become integer register 0), ready, and the
// shadow to store. The table updates at the edge; a dispatch wins over a wakeup, a wakeup
// over the re-set of a cancelled load (whose late wakeup may come in its resolution cycle).
module wk_isu_busy
  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter int unsigned DIS_W         = DECODE_W,
    parameter int unsigned NUM_INT_PREGS = INT_PREGS,
    parameter int unsigned NUM_FP_PREGS  = FP_PREGS
) (
    input  logic                                     clk_i,           // clock
    input  logic                                     rst_ni,          // reset, active low
    // Dispatch (S1)
    input  logic           [ DIS_W-1:0]              dis_accept_i,    // slot enters a queue
    input  wk_uop_t        [ DIS_W-1:0]              dis_uop_i,       // its micro-op
    output wk_isu_tag_t    [ DIS_W-1:0][OPS_MAX-1:0] dis_tag_o,       // source tags
    output logic           [ DIS_W-1:0][OPS_MAX-1:0] dis_ready_o,     // source ready
    output wk_shadow_t     [ DIS_W-1:0][OPS_MAX-1:0] dis_shadow_o,    // shadow to store
    // Wakeup and load resolution (this cycle)
    input  wk_isu_wakeup_t [WAKE_N-1:0]              wakeup_i,        // wakeup buses
    input  logic                                     ld_cancel_i,     // load resolution cancels
    input  wk_isu_tag_t                              ld_cancel_tag_i  // its destination
);

  if (NUM_INT_PREGS < 33 || NUM_INT_PREGS > (1 << PREG_W) ||
      NUM_FP_PREGS < 33 || NUM_FP_PREGS > (1 << PREG_W) || DIS_W < 1) begin : g_bad_param
    $error("wk_isu_busy: register counts must be 33 to 2**PREG_W, DIS_W at least 1");
  end

  localparam int unsigned INT_IDX_W = $clog2(NUM_INT_PREGS);
  localparam int unsigned FP_IDX_W = $clog2(NUM_FP_PREGS);

  logic [NUM_INT_PREGS-1:0] int_busy_q;
  logic [NUM_INT_PREGS-1:0] int_busy_d;
  logic [NUM_FP_PREGS-1:0] fp_busy_q;
  logic [NUM_FP_PREGS-1:0] fp_busy_d;

  // A wakeup is applied unless its shadow names the load that cancels in this cycle.
  logic [WAKE_N-1:0] wake_live;
  always_comb begin
    for (int unsigned b = 0; b < WAKE_N; b++) begin
      wake_live[b] = wakeup_i[b].valid && !(wakeup_i[b].shadow[0] && ld_cancel_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source tags: unused sources and x0 become integer register 0, which is never busy and
  // never named by a wakeup.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < DIS_W; k++) begin
      logic     [OPS_MAX-1:0] used;
      logic     [OPS_MAX-1:0] fp;
      wk_preg_t               preg [OPS_MAX];
      used = {dis_uop_i[k].rs3_used, dis_uop_i[k].rs2_used, dis_uop_i[k].rs1_used};
      fp = {dis_uop_i[k].rs3_fp, dis_uop_i[k].rs2_fp, dis_uop_i[k].rs1_fp};
      preg[0] = dis_uop_i[k].prs1;
      preg[1] = dis_uop_i[k].prs2;
      preg[2] = dis_uop_i[k].prs3;
      for (int unsigned o = 0; o < OPS_MAX; o++) begin
        if (used[o] && (fp[o] || (preg[o] != '0))) begin
          dis_tag_o[k][o].fp   = fp[o];
          dis_tag_o[k][o].preg = preg[o];
        end else begin
          dis_tag_o[k][o] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Readiness at dispatch
  // ---------------------------------------------------------------------------------------
  function automatic logic table_busy(wk_isu_tag_t tag, logic [NUM_INT_PREGS-1:0] int_busy,
                                      logic [NUM_FP_PREGS-1:0] fp_busy);
    logic busy;
    busy = 1'b0;
    if (tag.fp) begin
      if (32'(tag.preg) < NUM_FP_PREGS) busy = fp_busy[tag.preg[FP_IDX_W-1:0]];
    end else begin
      if (32'(tag.preg) < NUM_INT_PREGS) busy = int_busy[tag.preg[INT_IDX_W-1:0]];
    end
    return busy;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < DIS_W; k++) begin
      for (int unsigned o = 0; o < OPS_MAX; o++) begin
        wk_isu_tag_t tag;
        logic        zero;
        logic        in_group;
        logic        woken;
        logic        woken_sh1;
        logic        table_free;
        tag = dis_tag_o[k][o];
        zero = !tag.fp && (tag.preg == '0);
        // A producer in an older slot of this group: the table still shows the old owner.
        in_group = 1'b0;
        for (int unsigned j = 0; j < k; j++) begin
          if (dis_accept_i[j] && dis_uop_i[j].rd_we && (dis_uop_i[j].rd_fp == tag.fp) &&
              (dis_uop_i[j].pdst == tag.preg)) begin
            in_group = 1'b1;
          end
        end
        woken = 1'b0;
        woken_sh1 = 1'b0;
        for (int unsigned b = 0; b < WAKE_N; b++) begin
          if (wake_live[b] && (wakeup_i[b].fp == tag.fp) && (wakeup_i[b].pdst == tag.preg)) begin
            woken = 1'b1;
            woken_sh1 = woken_sh1 | wakeup_i[b].shadow[1];
          end
        end
        table_free = !table_busy(tag, int_busy_q, fp_busy_q) &&
            !(ld_cancel_i && (ld_cancel_tag_i == tag));
        dis_ready_o[k][o] = zero || (!in_group && (woken || table_free));
        dis_shadow_o[k][o] = {1'b0, !zero && !in_group && woken && woken_sh1};
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // busy_next reads a few fields of each micro-op
  // Register r of file fp: set by a dispatched destination or a cancelled load, cleared by an
  // applied wakeup; a dispatch set wins over a clear, a clear over a cancel set.
  function automatic logic busy_next(
      logic busy, logic fp, wk_preg_t r, logic [WAKE_N-1:0] live, wk_isu_wakeup_t [WAKE_N-1:0] wk,
      logic cancel, wk_isu_tag_t cancel_tag, logic [DIS_W-1:0] accept, wk_uop_t [DIS_W-1:0] uop);
    logic set;
    logic clear;
    clear = 1'b0;
    for (int unsigned b = 0; b < WAKE_N; b++) begin
      if (live[b] && (wk[b].fp == fp) && (wk[b].pdst == r)) clear = 1'b1;
    end
    // A cancelled load is busy again, unless the LSU already sends its late wakeup now.
    set = cancel && (cancel_tag.fp == fp) && (cancel_tag.preg == r) && !clear;
    for (int unsigned k = 0; k < DIS_W; k++) begin
      if (accept[k] && uop[k].rd_we && (uop[k].rd_fp == fp) && (uop[k].pdst == r)) set = 1'b1;
    end
    return set || (busy && !clear);
  endfunction

  always_comb begin
    for (int unsigned r = 0; r < NUM_INT_PREGS; r++) begin
      int_busy_d[r] = busy_next(
        int_busy_q[r],
        1'b0,
        wk_preg_t'(r),
        wake_live,
        wakeup_i,
        ld_cancel_i,
        ld_cancel_tag_i,
        dis_accept_i,
        dis_uop_i
      );
    end
    int_busy_d[0] = 1'b0;  // x0 is never busy
    for (int unsigned r = 0; r < NUM_FP_PREGS; r++) begin
      fp_busy_d[r] = busy_next(
        fp_busy_q[r],
        1'b1,
        wk_preg_t'(r),
        wake_live,
        wakeup_i,
        ld_cancel_i,
        ld_cancel_tag_i,
        dis_accept_i,
        dis_uop_i
      );
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_busy_q <= '0;
      fp_busy_q  <= '0;
    end else begin
      int_busy_q <= int_busy_d;
      fp_busy_q  <= fp_busy_d;
    end
  end

endmodule
