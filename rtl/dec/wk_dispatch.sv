// wk_dispatch: dispatch, stage S1: in-order allocation of ROB, issue-queue and LQ/SQ entries.
// Works on the rename output register (ren_dis_*) and an offset of its ops already dispatched.
// Combinational: each cycle the undispatched ops go in order, shifted to start at slot 0, for
// as long as each fits the registered free counts (ROB, the issue queue named by iq, LQ, SQ);
// the first that does not fit, and all after it, wait. dis_ren_ready_o is high when the last op
// of the group goes, so the next group can enter the register at the same edge. Each op gets
// rob_ptr = ROB tail + slot and lq_ptr/sq_ptr = LQ/SQ tail + older LQ/SQ-taking ops of the cycle.
// A serialize op goes alone in slot 0 into an empty ROB; nothing goes after it until the ROB is
// empty again. No dis_*_valid_o in a flush or mispredict cycle; a resolution's bit is cleared
// from every outgoing br_mask. dis_isu_valid_o and dis_lsu_valid_o are subsets of
// dis_rob_valid_o at the same slot. The counts and tails must account for every earlier dispatch.
module wk_dispatch
  import wk_pkg::*;
#(
    parameter  int unsigned DECODE_W       = wk_cfg_pkg::DECODE_W,
    parameter  int unsigned ROB_ENTRIES    = wk_cfg_pkg::ROB_ENTRIES,
    parameter  int unsigned IQ_INT_ENTRIES = wk_cfg_pkg::IQ_INT_ENTRIES,
    parameter  int unsigned IQ_MEM_ENTRIES = wk_cfg_pkg::IQ_MEM_ENTRIES,
    parameter  int unsigned IQ_FP_ENTRIES  = wk_cfg_pkg::IQ_FP_ENTRIES,
    parameter  int unsigned LQ_ENTRIES     = wk_cfg_pkg::LQ_ENTRIES,
    parameter  int unsigned SQ_ENTRIES     = wk_cfg_pkg::SQ_ENTRIES,
    localparam int unsigned RobCntW        = $clog2(ROB_ENTRIES + 1),
    localparam int unsigned IqIntCntW      = $clog2(IQ_INT_ENTRIES + 1),
    localparam int unsigned IqMemCntW      = $clog2(IQ_MEM_ENTRIES + 1),
    localparam int unsigned IqFpCntW       = $clog2(IQ_FP_ENTRIES + 1),
    localparam int unsigned LqCntW         = $clog2(LQ_ENTRIES + 1),
    localparam int unsigned SqCntW         = $clog2(SQ_ENTRIES + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Renamed group (rename output register)
    input  logic          [ DECODE_W-1:0] ren_dis_valid_i,
    input  wk_uop_t       [ DECODE_W-1:0] ren_dis_uop_i,
    output logic                          dis_ren_ready_o,     // the rest of the group goes
    // ROB allocation
    input  wk_rob_ptr_t                   rob_dis_tail_i,      // next entry to allocate
    input  logic          [  RobCntW-1:0] rob_dis_free_i,      // free entries
    input  logic                          rob_dis_empty_i,     // no op in the ROB
    output logic          [ DECODE_W-1:0] dis_rob_valid_o,     // contiguous from slot 0
    output wk_uop_t       [ DECODE_W-1:0] dis_rob_uop_o,
    // Issue-queue allocation
    input  logic          [IqIntCntW-1:0] isu_dis_free_int_i,
    input  logic          [IqMemCntW-1:0] isu_dis_free_mem_i,
    input  logic          [ IqFpCntW-1:0] isu_dis_free_fp_i,
    output logic          [ DECODE_W-1:0] dis_isu_valid_o,     // slot enters queue uop.iq
    output wk_uop_t       [ DECODE_W-1:0] dis_isu_uop_o,
    // LQ/SQ allocation
    input  wk_lq_ptr_t                    lsu_dis_lq_tail_i,
    input  wk_sq_ptr_t                    lsu_dis_sq_tail_i,
    input  logic          [   LqCntW-1:0] lsu_dis_lq_free_i,
    input  logic          [   SqCntW-1:0] lsu_dis_sq_free_i,
    output logic          [ DECODE_W-1:0] dis_lsu_valid_o,     // slot takes an LQ or SQ entry
    output wk_uop_t       [ DECODE_W-1:0] dis_lsu_uop_o,
    // Branch resolution, flush
    input  wk_br_update_t                 exu_br_update_i,
    input  wk_flush_t                     rob_flush_i,
    // Power controller: hold dispatch at an instruction boundary (quiesce)
    input  logic                          pmu_dis_stop_i
);

  // ---- Parameter checks (the pointer fields are sized by wk_cfg_pkg)
  if (DECODE_W < 1 || DECODE_W > ROB_ENTRIES) begin : g_bad_width
    $error("wk_dispatch: need 1 <= DECODE_W <= ROB_ENTRIES");
  end
  if (ROB_ENTRIES > (1 << ROB_IDX_W) || LQ_ENTRIES > (1 << LQ_IDX_W) ||
      SQ_ENTRIES > (1 << SQ_IDX_W) || LQ_ENTRIES < 2 || SQ_ENTRIES < 2) begin : g_bad_rings
    $error("wk_dispatch: ROB, LQ and SQ sizes must fit wk_pkg's pointer types");
  end
  if (IQ_INT_ENTRIES < 1 || IQ_MEM_ENTRIES < 1 || IQ_FP_ENTRIES < 1) begin : g_bad_iq
    $error("wk_dispatch: every issue queue needs at least one entry");
  end

  localparam int unsigned OffW = (DECODE_W > 1) ? $clog2(DECODE_W) : 1;
  localparam int unsigned SlotCntW = $clog2(DECODE_W + 1);
  // Width of the fit compares: every count and every free count fits it
  localparam int unsigned CmpA = (RobCntW > IqIntCntW) ? RobCntW : IqIntCntW;
  localparam int unsigned CmpB = (IqMemCntW > IqFpCntW) ? IqMemCntW : IqFpCntW;
  localparam int unsigned CmpC = (LqCntW > SqCntW) ? LqCntW : SqCntW;
  localparam int unsigned CmpAB = (CmpA > CmpB) ? CmpA : CmpB;
  localparam int unsigned CmpABC = (CmpAB > CmpC) ? CmpAB : CmpC;
  localparam int unsigned CmpW = (CmpABC > SlotCntW) ? CmpABC : SlotCntW;

  // ---- Which ops take LQ and SQ entries
  function automatic logic takes_lq(wk_op_e op);
    return (op == OP_LOAD) || (op == OP_LOADU) || (op == OP_LR);
  endfunction

  function automatic logic takes_sq(wk_op_e op);
    return (op == OP_STORE) || (op == OP_SC) || ((op >= OP_AMOSWAP) && (op <= OP_AMOMAXU));
  endfunction

  // ---- Ring pointer additions, wrapping by comparison with the ring size
  function automatic wk_rob_ptr_t rob_add(wk_rob_ptr_t p, logic [SlotCntW-1:0] n);
    logic [ROB_IDX_W:0] sum;
    wk_rob_ptr_t r;
    sum = (ROB_IDX_W + 1)'(p.idx) + (ROB_IDX_W + 1)'(n);
    r.wrap = p.wrap;
    r.idx = ROB_IDX_W'(sum);
    if (sum >= (ROB_IDX_W + 1)'(ROB_ENTRIES)) begin
      r.wrap = ~p.wrap;
      r.idx  = ROB_IDX_W'(sum - (ROB_IDX_W + 1)'(ROB_ENTRIES));
    end
    return r;
  endfunction

  function automatic wk_lq_ptr_t lq_add(wk_lq_ptr_t p, logic [SlotCntW-1:0] n);
    logic [LQ_IDX_W:0] sum;
    wk_lq_ptr_t r;
    sum = (LQ_IDX_W + 1)'(p.idx) + (LQ_IDX_W + 1)'(n);
    r.wrap = p.wrap;
    r.idx = LQ_IDX_W'(sum);
    if (sum >= (LQ_IDX_W + 1)'(LQ_ENTRIES)) begin
      r.wrap = ~p.wrap;
      r.idx  = LQ_IDX_W'(sum - (LQ_IDX_W + 1)'(LQ_ENTRIES));
    end
    return r;
  endfunction

  function automatic wk_sq_ptr_t sq_add(wk_sq_ptr_t p, logic [SlotCntW-1:0] n);
    logic [SQ_IDX_W:0] sum;
    wk_sq_ptr_t r;
    sum = (SQ_IDX_W + 1)'(p.idx) + (SQ_IDX_W + 1)'(n);
    r.wrap = p.wrap;
    r.idx = SQ_IDX_W'(sum);
    if (sum >= (SQ_IDX_W + 1)'(SQ_ENTRIES)) begin
      r.wrap = ~p.wrap;
      r.idx  = SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(SQ_ENTRIES));
    end
    return r;
  endfunction

  // ---- Kill and resolution
  logic kill;
  wk_br_mask_t resolve_oh;
  assign kill = rob_flush_i.valid || (exu_br_update_i.valid && exu_br_update_i.mispredict);
  always_comb begin
    resolve_oh = '0;
    if (exu_br_update_i.valid) resolve_oh[exu_br_update_i.br_tag] = 1'b1;
  end

  // ---- State
  logic [OffW-1:0] off_q;  // ops of the group in the register already dispatched
  logic ser_wait_q;  // a serialize op was dispatched: wait for an empty ROB

  // ---- Undispatched ops, shifted to start at slot 0 (the offset is a register: early select)
  logic [DECODE_W-1:0] sh_valid_s1;
  wk_uop_t [DECODE_W-1:0] sh_uop_s1;
  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      sh_valid_s1[k] = 1'b0;
      sh_uop_s1[k]   = ren_dis_uop_i[k];
      for (int unsigned o = 0; o < DECODE_W; o++) begin
        if ((off_q == OffW'(o)) && (o + k < DECODE_W)) begin
          sh_valid_s1[k] = ren_dis_valid_i[o+k];
          sh_uop_s1[k]   = ren_dis_uop_i[o+k];
        end
      end
    end
  end

  // ---- Resource needs: counts of the first k+1 undispatched ops
  logic [DECODE_W-1:0] lq_s1;
  logic [DECODE_W-1:0] sq_s1;
  logic [DECODE_W:0][SlotCntW-1:0] n_int_s1;
  logic [DECODE_W:0][SlotCntW-1:0] n_mem_s1;
  logic [DECODE_W:0][SlotCntW-1:0] n_fp_s1;
  logic [DECODE_W:0][SlotCntW-1:0] n_lq_s1;
  logic [DECODE_W:0][SlotCntW-1:0] n_sq_s1;
  assign n_int_s1[0] = '0;
  assign n_mem_s1[0] = '0;
  assign n_fp_s1[0]  = '0;
  assign n_lq_s1[0]  = '0;
  assign n_sq_s1[0]  = '0;
  for (genvar k = 0; k < DECODE_W; k++) begin : g_need
    assign lq_s1[k] = takes_lq(sh_uop_s1[k].op);
    assign sq_s1[k] = takes_sq(sh_uop_s1[k].op);
    assign n_int_s1[k+1] = n_int_s1[k] + SlotCntW'(sh_uop_s1[k].iq == IQ_INT);
    assign n_mem_s1[k+1] = n_mem_s1[k] + SlotCntW'(sh_uop_s1[k].iq == IQ_MEM);
    assign n_fp_s1[k+1] = n_fp_s1[k] + SlotCntW'(sh_uop_s1[k].iq == IQ_FP);
    assign n_lq_s1[k+1] = n_lq_s1[k] + SlotCntW'(lq_s1[k]);
    assign n_sq_s1[k+1] = n_sq_s1[k] + SlotCntW'(sq_s1[k]);
  end

  // ---- Fit and serialize rules, in order
  logic [DECODE_W-1:0] fit_s1;  // slot k fits with every older slot of the cycle
  logic [DECODE_W-1:0] go_s1;  // slot k is dispatched
  logic wait_ok_s1;  // no serialize op waits for the ROB to drain
  assign wait_ok_s1 = !ser_wait_q || rob_dis_empty_i;

  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      fit_s1[k] = sh_valid_s1[k] &&
          (CmpW'(k + 1) <= CmpW'(rob_dis_free_i)) &&
          (CmpW'(n_int_s1[k+1]) <= CmpW'(isu_dis_free_int_i)) &&
          (CmpW'(n_mem_s1[k+1]) <= CmpW'(isu_dis_free_mem_i)) &&
          (CmpW'(n_fp_s1[k+1]) <= CmpW'(isu_dis_free_fp_i)) &&
          (CmpW'(n_lq_s1[k+1]) <= CmpW'(lsu_dis_lq_free_i)) &&
          (CmpW'(n_sq_s1[k+1]) <= CmpW'(lsu_dis_sq_free_i));
      if (k == 0) begin
        fit_s1[k] = fit_s1[k] && (!sh_uop_s1[0].serialize || rob_dis_empty_i);
        go_s1[k]  = fit_s1[k] && wait_ok_s1 && !kill && !pmu_dis_stop_i;
      end else begin
        fit_s1[k] = fit_s1[k] && !sh_uop_s1[k].serialize && !sh_uop_s1[0].serialize;
        go_s1[k]  = go_s1[k-1] && fit_s1[k];
      end
    end
  end

  // The whole rest of the group goes (or nothing is left)
  assign dis_ren_ready_o = (go_s1 == sh_valid_s1);

  // ---- Outgoing ops
  wk_uop_t [DECODE_W-1:0] out_uop_s1;
  always_comb begin
    for (int unsigned k = 0; k < DECODE_W; k++) begin
      out_uop_s1[k]         = sh_uop_s1[k];
      out_uop_s1[k].rob_ptr = rob_add(rob_dis_tail_i, SlotCntW'(k));
      out_uop_s1[k].lq_ptr  = lq_add(lsu_dis_lq_tail_i, n_lq_s1[k]);
      out_uop_s1[k].sq_ptr  = sq_add(lsu_dis_sq_tail_i, n_sq_s1[k]);
      out_uop_s1[k].br_mask = sh_uop_s1[k].br_mask & ~resolve_oh;
      dis_rob_valid_o[k]    = go_s1[k];
      dis_isu_valid_o[k]    = go_s1[k] && (sh_uop_s1[k].iq != IQ_NONE);
      dis_lsu_valid_o[k]    = go_s1[k] && (lq_s1[k] || sq_s1[k]);
    end
  end

  assign dis_rob_uop_o = out_uop_s1;
  assign dis_isu_uop_o = out_uop_s1;
  assign dis_lsu_uop_o = out_uop_s1;

  // ---- Next state
  logic [OffW-1:0] off_d;
  logic [SlotCntW-1:0] n_go_s1;
  always_comb begin
    n_go_s1 = '0;
    for (int unsigned k = 0; k < DECODE_W; k++) n_go_s1 = n_go_s1 + SlotCntW'(go_s1[k]);
  end

  always_comb begin
    if (kill || dis_ren_ready_o) off_d = '0;
    else off_d = OffW'(SlotCntW'(off_q) + n_go_s1);
  end

  logic ser_wait_d;
  always_comb begin
    if (rob_flush_i.valid) ser_wait_d = 1'b0;
    else if (go_s1[0] && sh_uop_s1[0].serialize) ser_wait_d = 1'b1;
    else if (rob_dis_empty_i) ser_wait_d = 1'b0;
    else ser_wait_d = ser_wait_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_q      <= '0;
      ser_wait_q <= 1'b0;
    end else begin
      off_q      <= off_d;
      ser_wait_q <= ser_wait_d;
    end
  end

  // ---- Fields not used here: the rest of the resolution and flush messages
  logic unused_inputs;
  assign unused_inputs = ^{exu_br_update_i, rob_flush_i};

endmodule
