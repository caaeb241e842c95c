// wk_div: iterative radix-2 integer divider with early out, one op at a time.
// DIV, DIVU, REM, REMU and the W forms. Accept in EX1 (magnitudes and signs registered), INIT
// (significant-bit counts by priority trees; a zero divisor or a dividend below the divisor
// ends at once, else s = nN - nD + 1 iterations), ITER (one quotient bit per cycle), FIX
// (signs, ISA results for a zero divisor, W sign-extension), DONE (hold for the bus-1 slot).
// wb_req_o asks for the slot from the last ITER cycle (or FIX); a grant in cycle g sends
// wakeup_o in g+1 and res_o in g+2, which wk_exu registers onto bus 1 for g+3. busy_o is high
// while an op is held. A kill by mask or a flush empties the divider in any state; nothing is
// sent for it afterwards.
module wk_div
  import wk_pkg::*;
  import wk_isu_pkg::*;
  import wk_exu_pkg::*;
(
    input  logic           clk_i,        // clock
    input  logic           rst_ni,       // reset, active low
    // EX1
    input  logic           valid_i,      // a divide enters (kills of this cycle applied)
    input  wk_exec_req_t   req_i,        // op and operands
    // Recovery
    input  wk_br_update_t  br_update_i,  // mask clear, kill
    input  logic           flush_i,      // kill everything
    // Issue unit: slot and wakeup
    output logic           busy_o,       // an op is held (registered)
    output logic           wb_req_o,     // asks for a bus-1 slot (registered)
    input  logic           wb_gnt_i,     // slot granted: bus 1 in three cycles
    output wk_wakeup_t     wakeup_o,     // result on bus 1 in two cycles
    // Result into the bus-1 register
    output wk_exu_result_t res_o         // two cycles after the grant
);

  localparam int unsigned CNT_W = $clog2(XLEN) + 1;  // iterations, 1 to 64

  typedef enum logic [2:0] {
    DIV_IDLE = 3'd0,
    DIV_INIT = 3'd1,
    DIV_ITER = 3'd2,
    DIV_FIX  = 3'd3,
    DIV_DONE = 3'd4
  } div_state_e;

  // Control
  div_state_e state_q, state_d;
  logic granted_q, granted_d;  // the slot is granted; the result goes out at g+2
  logic                    gnt1_q;  // grant one cycle ago: wakeup
  logic                    gnt2_q;  // grant two cycles ago: result out
  // Datapath
  wk_xlen_t                a_mag_q;  // dividend magnitude
  wk_xlen_t                b_mag_q;  // divisor magnitude
  logic                    neg_quo_q;  // negate the quotient
  logic                    neg_rem_q;  // negate the remainder (sign of the dividend)
  logic                    zero_q;  // divisor zero
  logic                    is_rem_q;
  logic                    word_q;
  logic                    rd_we_q;
  wk_preg_t                pdst_q;
  wk_rob_ptr_t             rob_ptr_q;
  wk_br_mask_t             mask_q;
  wk_xlen_t                rem_q;  // partial remainder
  wk_xlen_t                quo_q;  // quotient bits so far
  wk_xlen_t                rest_q;  // dividend bits still to shift in, left-aligned
  logic        [CNT_W-1:0] count_q;  // iterations left
  wk_xlen_t                result_q;

  logic                    kill;
  assign kill = (state_q != DIV_IDLE) && op_kill(mask_q, br_update_i, flush_i);

  // ---------------------------------------------------------------------------------------
  // Accept (EX1): extend, magnitudes, signs
  // ---------------------------------------------------------------------------------------
  logic     op_signed;
  wk_xlen_t a_ext;
  wk_xlen_t b_ext;
  logic     a_neg;
  logic     b_neg;
  wk_xlen_t a_mag;
  wk_xlen_t b_mag;

  assign op_signed = (req_i.uop.op == OP_DIV) || (req_i.uop.op == OP_REM);
  always_comb begin
    a_ext = req_i.rs1;
    b_ext = req_i.rs2;
    if (req_i.uop.word) begin
      a_ext = {{(XLEN - 32) {op_signed & req_i.rs1[31]}}, req_i.rs1[31:0]};
      b_ext = {{(XLEN - 32) {op_signed & req_i.rs2[31]}}, req_i.rs2[31:0]};
    end
  end
  assign a_neg = op_signed && a_ext[XLEN-1];
  assign b_neg = op_signed && b_ext[XLEN-1];
  assign a_mag = a_neg ? (~a_ext + 1'b1) : a_ext;
  assign b_mag = b_neg ? (~b_ext + 1'b1) : b_ext;

  // ---------------------------------------------------------------------------------------
  // INIT: significant bits, iteration count, initial remainder and aligned dividend
  // ---------------------------------------------------------------------------------------
  // Index of the highest set bit (0 for zero) by a balanced priority tree: a node of level l
  // covers 2**l bits and takes the index of its upper child when that child has a set bit, so
  // the count is six OR/multiplexer levels deep and INIT (count, subtract, two shifts) stays
  // within one cycle.
  function automatic logic [CNT_W-2:0] msb_index(wk_xlen_t x);
    logic [XLEN-1:0]            any;
    logic [XLEN-1:0][CNT_W-2:0] idx;
    logic [XLEN-1:0]            any_next;
    logic [XLEN-1:0][CNT_W-2:0] idx_next;
    any = x;
    idx = '0;
    for (int unsigned lvl = 1; lvl < CNT_W; lvl++) begin
      any_next = '0;
      idx_next = '0;
      for (int unsigned n = 0; n < (XLEN >> lvl); n++) begin
        any_next[n] = any[2*n+1] || any[2*n];
        idx_next[n] = any[2*n+1] ? idx[2*n+1] : idx[2*n];
        idx_next[n][lvl-1] = any[2*n+1];
      end
      any = any_next;
      idx = idx_next;
    end
    return idx[0];
  endfunction

  logic [CNT_W-2:0] a_msb;
  logic [CNT_W-2:0] b_msb;
  logic             early;  // no iteration: zero divisor, or dividend below divisor
  logic [CNT_W-1:0] iters;  // nN - nD + 1

  assign a_msb = msb_index(a_mag_q);
  assign b_msb = msb_index(b_mag_q);
  assign early = zero_q || (a_mag_q == '0) || (a_msb < b_msb);
  assign iters = CNT_W'(a_msb) - CNT_W'(b_msb) + 1'b1;

  // ---------------------------------------------------------------------------------------
  // ITER: shift in the next dividend bit, subtract the divisor when it fits
  // ---------------------------------------------------------------------------------------
  logic [XLEN:0] shifted;  // 2 * remainder + next bit, below 2 * divisor
  logic [XLEN+1:0] trial;
  logic fits;

  assign shifted = {rem_q, rest_q[XLEN-1]};
  assign trial = {1'b0, shifted} - {2'b00, b_mag_q};
  assign fits = !trial[XLEN+1];

  // ---------------------------------------------------------------------------------------
  // FIX: signs, zero divisor, W forms
  // ---------------------------------------------------------------------------------------
  wk_xlen_t quo_fix;
  wk_xlen_t rem_fix;
  wk_xlen_t res_fix;

  always_comb begin
    quo_fix = neg_quo_q ? (~quo_q + 1'b1) : quo_q;
    if (zero_q) quo_fix = '1;
    rem_fix = neg_rem_q ? (~rem_q + 1'b1) : rem_q;
    res_fix = is_rem_q ? rem_fix : quo_fix;
    if (word_q) res_fix = {{(XLEN - 32) {res_fix[31]}}, res_fix[31:0]};
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      DIV_IDLE: if (valid_i) state_d = DIV_INIT;
      DIV_INIT: state_d = early ? DIV_FIX : DIV_ITER;
      DIV_ITER: if (count_q == CNT_W'(1)) state_d = DIV_FIX;
      DIV_FIX:  state_d = DIV_DONE;
      DIV_DONE: if (gnt2_q) state_d = DIV_IDLE;
      default:  state_d = DIV_IDLE;
    endcase
    granted_d = (granted_q || wb_gnt_i) && !(state_q == DIV_DONE && gnt2_q);
    if (kill) begin
      state_d   = DIV_IDLE;
      granted_d = 1'b0;
    end
  end

  assign wb_req_o = !granted_q && ((state_q == DIV_ITER && count_q == CNT_W'(1)) ||
                                   (state_q == DIV_FIX) || (state_q == DIV_DONE));
  assign busy_o = (state_q != DIV_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      granted_q <= 1'b0;
      gnt1_q <= 1'b0;
      gnt2_q <= 1'b0;
    end else begin
      state_q <= state_d;
      granted_q <= granted_d;
      gnt1_q <= wb_gnt_i && !kill;
      gnt2_q <= gnt1_q && !kill;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (state_q == DIV_IDLE && valid_i) begin
      a_mag_q <= a_mag;
      b_mag_q <= b_mag;
      neg_quo_q <= a_neg ^ b_neg;
      neg_rem_q <= a_neg;
      zero_q <= (b_ext == '0);
      is_rem_q <= (req_i.uop.op == OP_REM) || (req_i.uop.op == OP_REMU);
      word_q <= req_i.uop.word;
      rd_we_q <= req_i.uop.rd_we;
      pdst_q <= req_i.uop.pdst;
      rob_ptr_q <= req_i.uop.rob_ptr;
    end
    if (state_q == DIV_IDLE && valid_i) begin
      mask_q <= br_mask_clear(req_i.uop.br_mask, br_update_i);
    end else if (br_update_i.valid) begin
      mask_q <= br_mask_clear(mask_q, br_update_i);
    end
    if (state_q == DIV_INIT) begin
      quo_q <= '0;
      if (early) begin
        rem_q <= a_mag_q;
      end else begin
        rem_q   <= a_mag_q >> iters;
        rest_q  <= a_mag_q << (CNT_W'(XLEN) - iters);
        count_q <= iters;
      end
    end
    if (state_q == DIV_ITER) begin
      rem_q   <= fits ? trial[XLEN-1:0] : shifted[XLEN-1:0];
      quo_q   <= {quo_q[XLEN-2:0], fits};
      rest_q  <= rest_q << 1;
      count_q <= count_q - 1'b1;
    end
    if (state_q == DIV_FIX) result_q <= res_fix;
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    wakeup_o.valid = gnt1_q && rd_we_q;
    wakeup_o.fp = 1'b0;
    wakeup_o.pdst = pdst_q;
    res_o.valid = gnt2_q && !kill;
    res_o.rd_we = rd_we_q;
    res_o.pdst = pdst_q;
    res_o.rob_ptr = rob_ptr_q;
    res_o.br_mask = br_mask_clear(mask_q, br_update_i);
    res_o.data = result_q;
  end

  // The valid bit of the request is valid_i; rs3 and the other payload fields are unused.
  logic unused_req;
  assign unused_req = ^{req_i.valid, req_i.rs3, req_i.uop};

endmodule
