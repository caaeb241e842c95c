// wk_fpu_div: iterative divide and square root, binary32 and binary64, one op at a time.
// SRT with digits {-1, 0, 1}, a carry-save partial remainder and two digits per cycle (radix
// 4 as two radix-2 steps), on-the-fly conversion (doc/fpu.rst, "Divide and square root").
// F1 (valid_i): unpack and special cases, registered; NRM: subnormal operands normalized,
// initial remainder; ITER: 28 (binary64) or 13 (binary32) cycles; FIN: remainder sign and
// zero test, quotient correction, one-bit normalization, right shift of a subnormal quotient;
// RND: round and pack into the result register; WAIT: gnt_o in the first cycle with a free
// slot (slot_free_i), which also sends the wakeup; SEND: out_o valid (wk_fpu registers it onto
// the bus, two cycles after the grant). busy_o is high from NRM to SEND; wait_o in WAIT.
// A kill by mask or a flush returns the divider to IDLE in any state.
module wk_fpu_div
  import wk_pkg::*;
  import wk_isu_pkg::*;
  import wk_fpu_pkg::*;
(
    input  logic                clk_i,        // clock
    input  logic                rst_ni,       // reset, active low
    // F1
    input  logic                valid_i,      // an op enters (kills of this cycle applied)
    input  wk_exec_req_t        req_i,        // op and operands
    input  logic          [2:0] frm_i,        // frm, for the dynamic rounding mode
    // Recovery
    input  wk_br_update_t       br_update_i,  // mask clear, kill
    input  logic                flush_i,      // kill everything
    // Result-bus slot
    input  logic                slot_free_i,  // the bus slot two cycles ahead is free
    output logic                gnt_o,        // slot taken: wakeup now, bus in two cycles
    output wk_fpu_meta_t        meta_o,       // payload of the held op (for the wakeup)
    output logic                busy_o,       // an op is held (registered)
    output logic                wait_o,       // the result waits for a slot (registered)
    // SEND
    output wk_fpu_out_t         out_o         // the result, one cycle after the grant
);

  localparam int unsigned FR = 58;  // remainder fraction bits
  localparam int unsigned RW = FR + 4;  // remainder width: four integer bits
  localparam int unsigned QW = 57;  // quotient register: 56 digits and a sign position
  localparam logic [4:0] ITER_D = 5'd28;
  localparam logic [4:0] ITER_S = 5'd13;

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_NRM  = 3'd1,
    ST_ITER = 3'd2,
    ST_FIN  = 3'd3,
    ST_RND  = 3'd4,
    ST_WAIT = 3'd5,
    ST_SEND = 3'd6
  } st_e;

  st_e                      st_q;
  st_e                      st_d;
  logic                     live;

  // ---------------------------------------------------------------------------------------
  // Held operands and payload (datapath: loaded with enables, no reset)
  // ---------------------------------------------------------------------------------------
  wk_fpu_meta_t             meta_q;
  logic                     sqrt_q;
  logic                     dbl_q;
  logic         [      2:0] rm_q;
  logic                     sign_q;
  wk_fexp_t                 ea_q;
  wk_fexp_t                 eb_q;
  logic         [MAN_W-1:0] ma_q;
  logic         [MAN_W-1:0] mb_q;
  logic                     spec_q;  // the result is spec_val_q
  logic         [     63:0] spec_val_q;
  wk_fflags_t               spec_flags_q;

  assign live = !op_kill(meta_q.br_mask, br_update_i, flush_i);

  // F1: unpack and special cases
  wk_funp_t          ua;
  wk_funp_t          ub;
  logic              f1_sqrt;
  logic              f1_spec;
  logic       [63:0] f1_spec_val;
  wk_fflags_t        f1_spec_flags;
  logic              f1_sign;

  assign f1_sqrt = (req_i.uop.op == OP_FSQRT);
  assign ua = unpack(req_i.rs1, req_i.uop.fp_dbl);
  assign ub = unpack(req_i.rs2, req_i.uop.fp_dbl);
  assign f1_sign = f1_sqrt ? ua.sign : (ua.sign ^ ub.sign);

  always_comb begin
    logic d;
    d = req_i.uop.fp_dbl;
    f1_spec = 1'b1;
    f1_spec_val = qnan_of(d);
    f1_spec_flags = '0;
    if (f1_sqrt) begin
      if (ua.nan) begin
        f1_spec_flags[FLAG_NV] = ua.snan;
      end else if (ua.zero) begin
        f1_spec_val = zero_of(d, ua.sign);
      end else if (ua.sign) begin
        f1_spec_flags[FLAG_NV] = 1'b1;
      end else if (ua.infinite) begin
        f1_spec_val = inf_of(d, 1'b0);
      end else begin
        f1_spec = 1'b0;
      end
    end else begin
      if (ua.nan || ub.nan) begin
        f1_spec_flags[FLAG_NV] = ua.snan || ub.snan;
      end else if ((ua.zero && ub.zero) || (ua.infinite && ub.infinite)) begin
        f1_spec_flags[FLAG_NV] = 1'b1;
      end else if (ua.infinite || ub.zero) begin
        f1_spec_val = inf_of(d, f1_sign);
        f1_spec_flags[FLAG_DZ] = ub.zero && !ua.infinite;
      end else if (ua.zero || ub.infinite) begin
        f1_spec_val = zero_of(d, f1_sign);
      end else begin
        f1_spec = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      meta_q.rob_ptr <= req_i.uop.rob_ptr;
      meta_q.br_mask <= br_mask_clear(req_i.uop.br_mask, br_update_i);
      meta_q.rd_we   <= req_i.uop.rd_we;
      meta_q.rd_fp   <= req_i.uop.rd_fp;
      meta_q.pdst    <= req_i.uop.pdst;
      sqrt_q         <= f1_sqrt;
      dbl_q          <= req_i.uop.fp_dbl;
      rm_q           <= (req_i.uop.rm == 3'(RM_DYN)) ? frm_i : req_i.uop.rm;
      sign_q         <= f1_sign;
      ea_q           <= ua.exp;
      eb_q           <= ub.exp;
      ma_q           <= ua.man;
      mb_q           <= ub.man;
      spec_q         <= f1_spec;
      spec_val_q     <= f1_spec_val;
      spec_flags_q   <= f1_spec_flags;
    end else if (st_q != ST_IDLE) begin
      meta_q.br_mask <= br_mask_clear(meta_q.br_mask, br_update_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // NRM: normalization and the initial remainder
  // ---------------------------------------------------------------------------------------
  logic     [   RW-1:0] ws_q;
  logic     [   RW-1:0] wc_q;
  logic     [   RW-1:0] dv_q;  // divisor D = mb / 2 (division)
  logic     [   QW-1:0] q_q;  // quotient or root, on-the-fly form
  logic     [   QW-1:0] qm_q;  // q_q minus one unit of the last digit
  logic     [      4:0] cnt_q;  // iterations left
  logic     [      5:0] pos_q;  // digit position of the next step: 2**-(pos+1) in [55:0] terms
  wk_fexp_t             er_q;  // exponent of the result's bit 63 when the quotient is normalized

  logic     [MAN_W-1:0] nrm_a;
  logic     [MAN_W-1:0] nrm_b;
  wk_fexp_t             nrm_ea;
  wk_fexp_t             nrm_eb;

  always_comb begin
    logic [5:0] lza;
    logic [5:0] lzb;
    lza = lzc53(ma_q);
    lzb = lzc53(mb_q);
    nrm_a = ma_q << lza;
    nrm_b = mb_q << lzb;
    nrm_ea = ea_q - wk_fexp_t'({8'b0, lza});
    nrm_eb = eb_q - wk_fexp_t'({8'b0, lzb});
  end

  // ---------------------------------------------------------------------------------------
  // ITER: two radix-2 SRT steps. The remainder estimate is the top five bits (four integer,
  // one fraction) of the doubled carry-save vectors: q = 1 at or above 0, 0 at -1/2, -1 below.
  // Division adds -qD; square root adds -q(2S + q 2**-(j+1)) with S the root so far.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [RW-1:0] ws;
    logic [RW-1:0] wc;
    logic [QW-1:0] q;
    logic [QW-1:0] qm;
  } step_t;

  function automatic step_t srt_step(step_t s, logic is_sqrt, logic [RW-1:0] dv, logic [5:0] pos);
    step_t          r;
    logic  [RW-1:0] ws2;
    logic  [RW-1:0] wc2;
    logic  [   4:0] y;
    logic           q_pos;
    logic           q_neg;
    logic  [RW-1:0] term;
    logic  [RW-1:0] ulp;
    logic  [RW-1:0] s2;
    logic  [QW-1:0] dig;
    ws2 = s.ws << 1;
    wc2 = s.wc << 1;
    y = ws2[RW-1:RW-5] + wc2[RW-1:RW-5];
    q_pos = !y[4];
    q_neg = y[4] && (y != 5'b11111);
    // The root so far S is q, in units of 2**-56, scaled to the remainder's 2**-58 units; ulp
    // is 2**-(j+1) at this step. Digit 1 adds -(2S + ulp), digit -1 adds 2S - ulp, which is
    // 2(S - 2**-j) + 3 ulp: both are concatenations with the root's bits, no adder.
    ulp = RW'(1) << (FR - 32'(pos) - 1);
    if (is_sqrt) begin
      if (q_pos) s2 = ~(((RW'(s.q) << 3) | ulp));
      else s2 = (RW'(s.qm) << 3) | (ulp << 1) | ulp;
    end else begin
      s2 = q_pos ? ~dv : dv;
    end
    term = (q_pos || q_neg) ? s2 : '0;
    r.ws = ws2 ^ wc2 ^ term;
    r.wc = (((ws2 & wc2) | (ws2 & term) | (wc2 & term)) << 1) | RW'(q_pos);
    dig  = QW'(1) << (6'd55 - pos);
    if (q_pos) begin
      r.q  = s.q | dig;
      r.qm = s.q;
    end else if (q_neg) begin
      r.q  = s.qm | dig;
      r.qm = s.qm;
    end else begin
      r.q  = s.q;
      r.qm = s.qm | dig;
    end
    return r;
  endfunction

  step_t it_cur;
  step_t it_one;
  step_t it_two;

  assign it_cur = '{ws: ws_q, wc: wc_q, q: q_q, qm: qm_q};
  assign it_one = srt_step(it_cur, sqrt_q, dv_q, pos_q);
  assign it_two = srt_step(it_one, sqrt_q, dv_q, pos_q + 6'd1);

  // ---------------------------------------------------------------------------------------
  // FIN: remainder sign and zero test, correction, normalization, subnormal shift
  // ---------------------------------------------------------------------------------------
  logic     [  63:0] fin_n;
  logic     [QW-1:0] fin_q;  // corrected quotient or root
  logic              fin_st;
  wk_fexp_t          fin_e;

  always_comb begin
    logic     [RW-1:0] w;
    logic     [RW-1:0] wd;
    logic     [RW-1:0] corr;
    logic              neg;
    logic     [  63:0] n;
    logic     [   6:0] dsh;
    wk_fexp_t          e;
    wk_fexp_t          emin;
    logic     [ 127:0] t;
    // Correction term: D for division; for the root, 2(S - u) + u = 2 qm + u with u the unit
    // of the last digit.
    if (sqrt_q) corr = (RW'(qm_q) << 3) | (RW'(1) << (FR - 32'(pos_q)));
    else corr = dv_q;
    w = ws_q + wc_q;
    wd = ws_q + wc_q + corr;
    neg = w[RW-1];
    fin_q = neg ? qm_q : q_q;
    fin_st = neg ? (wd != '0) : (w != '0);
    // Quotient bit 55 (value 2**-1) set: 2q in [1, 2); else bit 54 leads.
    if (fin_q[55]) begin
      n = {fin_q[55:0], 8'b0};
      e = er_q;
    end else begin
      n = {fin_q[54:0], 9'b0};
      e = er_q - 14'sd1;
    end
    emin = emin_of(dbl_q);
    dsh = '0;
    t = '0;
    if (e < emin) begin
      dsh = ((emin - e) > 14'sd64) ? 7'd64 : 7'(emin - e);
      t = {n, 64'b0} >> dsh;
      fin_n = t[127:64];
      fin_st = fin_st || (t[63:0] != '0);
      fin_e = emin;
    end else begin
      fin_n = n;
      fin_e = e;
    end
  end

  logic       [63:0] rnd_n_q;
  logic              rnd_st_q;
  wk_fexp_t          rnd_e_q;
  wk_fres_t          rnd;
  logic       [63:0] res_q;
  wk_fflags_t        res_flags_q;

  assign rnd = round_pack(sign_q, dbl_q, rm_q, rnd_n_q, rnd_st_q, rnd_e_q);

  // ---------------------------------------------------------------------------------------
  // State and datapath registers
  // ---------------------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    if (valid_i) begin
      st_d = ST_NRM;
    end else if (!live) begin
      st_d = ST_IDLE;
    end else begin
      case (st_q)
        ST_NRM:  st_d = ST_ITER;
        ST_ITER: if (cnt_q == 5'd1) st_d = ST_FIN;
        ST_FIN:  st_d = ST_RND;
        ST_RND:  st_d = ST_WAIT;
        ST_WAIT: if (slot_free_i) st_d = ST_SEND;
        ST_SEND: st_d = ST_IDLE;
        default: st_d = ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) st_q <= ST_IDLE;
    else st_q <= st_d;
  end

  always_ff @(posedge clk_i) begin
    if (st_q == ST_NRM) begin
      if (sqrt_q) begin
        // Odd exponent: the radicand doubles; X = R / 4 and the remainder starts at X - 1.
        ws_q <= (RW'(nrm_a) << (FR - 54 + 32'(nrm_ea[0]))) - (RW'(1) << FR);
        er_q <= nrm_ea >>> 1;
      end else begin
        ws_q <= RW'(nrm_a) << (FR - 54);
        er_q <= nrm_ea - nrm_eb;
      end
      wc_q  <= '0;
      dv_q  <= RW'(nrm_b) << (FR - 53);
      q_q   <= sqrt_q ? (QW'(1) << 56) : '0;
      // qm is q minus the unit of the last digit: 1 - 1 for the root, 0 - 1 for the quotient.
      qm_q  <= sqrt_q ? '0 : {1'b1, {(QW - 1) {1'b0}}};
      cnt_q <= dbl_q ? ITER_D : ITER_S;
      pos_q <= '0;
    end else if (st_q == ST_ITER) begin
      ws_q  <= it_two.ws;
      wc_q  <= it_two.wc;
      q_q   <= it_two.q;
      qm_q  <= it_two.qm;
      cnt_q <= cnt_q - 5'd1;
      pos_q <= pos_q + 6'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q == ST_FIN) begin
      rnd_n_q  <= fin_n;
      rnd_st_q <= fin_st;
      rnd_e_q  <= fin_e;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q == ST_RND) begin
      res_q       <= spec_q ? spec_val_q : rnd.value;
      res_flags_q <= spec_q ? spec_flags_q : rnd.flags;
    end
  end

  assign gnt_o = (st_q == ST_WAIT) && live && slot_free_i;

  // Fields the divider does not use: rs3, the sub flags (normalization tests the count), the
  // quotient's sign position after the correction.
  logic unused_div;
  assign unused_div = ^{req_i.valid, req_i.rs3, req_i.uop, ua.sub, ub.sub, fin_q[QW-1]};
  assign meta_o = meta_q;
  assign busy_o = (st_q != ST_IDLE);
  assign wait_o = (st_q == ST_WAIT);

  always_comb begin
    out_o.valid = (st_q == ST_SEND) && live;
    out_o.meta = meta_q;
    out_o.meta.br_mask = br_mask_clear(meta_q.br_mask, br_update_i);
    out_o.value = res_q;
    out_o.flags = res_flags_q;
  end

endmodule
