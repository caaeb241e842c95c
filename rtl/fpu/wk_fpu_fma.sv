// wk_fpu_fma: the FMA pipeline, six stages F1 to F6, one op per cycle (doc/fpu.rst).
// fmadd, fmsub, fnmadd, fnmsub, fadd, fsub, fmul, fcvt.s.d, fcvt.d.s and the conversions from
// integer, binary32 and binary64, every rounding mode, subnormals in hardware.
// F1 unpack, normalize a and b, special cases; F2 four 53x14 digit products and the addend
// alignment; F3 the 106-bit product; F4 the 163-bit add; F5 magnitude, leading-zero count and
// normalizing shift; F6 round and pack. out_o is combinational in F6 (wk_fpu registers it onto
// the result bus): an op at F1 in cycle t is on the bus in t+6. f3_valid_o and f5_valid_o give
// the result-bus slot owners; f5 is also the wakeup stage. Every stage drops ops killed by mask
// or flush and clears resolved mask bits.
module wk_fpu_fma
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
    // Stage occupancy (live ops) for the result-bus slots and the wakeup
    output logic                f3_valid_o,   // F3 holds an op (bus in four cycles)
    output logic                f5_valid_o,   // F5 holds a live op (bus in two cycles)
    output wk_fpu_meta_t        f5_meta_o,    // its payload
    output logic                busy_o,       // any stage F2 to F6 holds an op
    // F6
    output wk_fpu_out_t         out_o         // result of the op in F6
);

  localparam int unsigned ACC_W = 161;  // aligned addend, bits 160 to 0
  localparam int unsigned SUM_W = 163;  // signed sum
  localparam int unsigned NRM_W = 162;  // magnitude
  localparam int unsigned SH_MAX = 161;

  // ---------------------------------------------------------------------------------------
  // F1: operand map, unpack, normalization of the product operands, special cases
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    wk_fpu_meta_t     meta;
    logic             dbl;        // destination format
    logic [2:0]       rm;
    logic             sp;         // product sign
    logic             sc;         // addend sign
    wk_fexp_t         ea;
    wk_fexp_t         eb;
    wk_fexp_t         ec;
    logic [MAN_W-1:0] ma;
    logic [MAN_W-1:0] mb;
    logic [MAN_W-1:0] mc;
    logic             p_zero;     // the product is exactly zero
    logic             c_zero;
    logic             i2f;        // integer conversion: the magnitude enters at F2
    logic [63:0]      int_mag;
    logic             spec_nan;   // the result is the canonical NaN
    logic             spec_inf;   // the result is an infinity of sign spec_sign
    logic             spec_sign;
    logic             spec_nv;    // invalid operation
  } f1_t;

  wk_funp_t        ua;
  wk_funp_t        ub;
  wk_funp_t        uc;
  wk_funp_t        op_a;
  wk_funp_t        op_b;
  wk_funp_t        op_c;
  f1_t             f1;
  logic            src_dbl;
  logic            neg_p;
  logic            neg_c;
  logic     [ 5:0] lz_a;
  logic     [ 5:0] lz_b;
  logic            int_neg;
  logic     [63:0] int_val;

  wk_funp_t        one;
  wk_funp_t        zero;
  always_comb begin
    one       = '0;
    one.man   = {1'b1, 52'b0};
    zero      = '0;
    zero.exp  = emin_of(req_i.uop.fp_dbl);
    zero.zero = 1'b1;
  end

  // fcvt.s.d and fcvt.d.s unpack rs1 in the other format than the destination's.
  assign src_dbl = (req_i.uop.op == OP_FCVT_F2F) ? !req_i.uop.fp_dbl : req_i.uop.fp_dbl;
  assign ua = unpack(req_i.rs1, src_dbl);
  assign ub = unpack(req_i.rs2, req_i.uop.fp_dbl);
  assign uc = unpack(req_i.rs3, req_i.uop.fp_dbl);
  assign neg_p = (req_i.uop.op == OP_FNMSUB) || (req_i.uop.op == OP_FNMADD);
  assign neg_c = (req_i.uop.op == OP_FMSUB) || (req_i.uop.op == OP_FNMADD) ||
      (req_i.uop.op == OP_FSUB);

  // Integer source of a conversion: 32-bit forms take rs1[31:0].
  always_comb begin
    if (req_i.uop.word) begin
      int_neg = !req_i.uop.fcvt_unsigned && req_i.rs1[31];
      int_val = req_i.uop.fcvt_unsigned ? {32'b0, req_i.rs1[31:0]} :
          {{32{req_i.rs1[31]}}, req_i.rs1[31:0]};
    end else begin
      int_neg = !req_i.uop.fcvt_unsigned && req_i.rs1[63];
      int_val = req_i.rs1;
    end
  end

  always_comb begin
    op_a = ua;
    op_b = ub;
    op_c = uc;
    case (req_i.uop.op)
      OP_FADD, OP_FSUB: begin
        op_b = one;
        op_c = ub;
      end
      OP_FMUL: begin
        op_c = zero;
        op_c.sign = ua.sign ^ ub.sign;
      end
      OP_FCVT_F2F: begin
        op_b = one;
        op_c = zero;
        op_c.sign = ua.sign;
      end
      OP_FCVT_I2F: begin
        op_a = zero;
        op_a.sign = int_neg;
        op_b = one;
        op_c = zero;
        op_c.sign = int_neg;
      end
      default: ;
    endcase
  end

  assign lz_a = lzc53(op_a.man);
  assign lz_b = lzc53(op_b.man);

  always_comb begin
    logic inf_x_zero;
    logic p_inf;
    logic any_nan;
    f1.meta.rob_ptr = req_i.uop.rob_ptr;
    f1.meta.br_mask = br_mask_clear(req_i.uop.br_mask, br_update_i);
    f1.meta.rd_we = req_i.uop.rd_we;
    f1.meta.rd_fp = req_i.uop.rd_fp;
    f1.meta.pdst = req_i.uop.pdst;
    f1.dbl = req_i.uop.fp_dbl;
    f1.rm = (req_i.uop.rm == 3'(RM_DYN)) ? frm_i : req_i.uop.rm;
    f1.sp = op_a.sign ^ op_b.sign ^ neg_p;
    f1.sc = op_c.sign ^ neg_c;
    // A subnormal product operand is normalized (zero stays zero: count 53 shifts it out).
    f1.ma = op_a.sub ? (op_a.man << lz_a) : op_a.man;
    f1.mb = op_b.sub ? (op_b.man << lz_b) : op_b.man;
    f1.ea = op_a.sub ? (op_a.exp - wk_fexp_t'({8'b0, lz_a})) : op_a.exp;
    f1.eb = op_b.sub ? (op_b.exp - wk_fexp_t'({8'b0, lz_b})) : op_b.exp;
    f1.ec = op_c.exp;
    f1.mc = op_c.man;
    f1.p_zero = op_a.zero || op_b.zero;
    f1.c_zero = op_c.zero;
    f1.i2f = (req_i.uop.op == OP_FCVT_I2F);
    f1.int_mag = int_neg ? (~int_val + 64'd1) : int_val;
    inf_x_zero = (op_a.infinite && op_b.zero) || (op_a.zero && op_b.infinite);
    p_inf = op_a.infinite || op_b.infinite;
    any_nan = op_a.nan || op_b.nan || op_c.nan;
    f1.spec_nv = op_a.snan || op_b.snan || op_c.snan ||
        (!op_a.nan && !op_b.nan && inf_x_zero) ||
        (!any_nan && p_inf && op_c.infinite && (f1.sp != f1.sc));
    f1.spec_nan = any_nan || f1.spec_nv;
    f1.spec_inf = !f1.spec_nan && (p_inf || op_c.infinite);
    f1.spec_sign = p_inf ? f1.sp : f1.sc;
  end

  // ---------------------------------------------------------------------------------------
  // F2: digit products, alignment amount and addend shift
  // ---------------------------------------------------------------------------------------
  f1_t  f2_q;
  logic f2_valid_q;
  logic f2_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f2_valid_q <= 1'b0;
    else f2_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) f2_q <= f1;
  end

  assign f2_live = f2_valid_q && !op_kill(f2_q.meta.br_mask, br_update_i, flush_i);

  typedef struct packed {
    wk_fpu_meta_t     meta;
    logic             dbl;
    logic [2:0]       rm;
    logic             sp;
    logic             sc;
    logic [3:0][66:0] pp;         // digit products ma * mb[14k+13:14k]
    logic             p_tiny;     // the product is replaced by one unit of sticky
    logic [ACC_W-1:0] acc_c;      // aligned addend
    logic             c_sticky;   // addend bits shifted out
    wk_fexp_t         e160;       // unbiased exponent of bit 160
    logic             spec_nan;
    logic             spec_inf;
    logic             spec_sign;
    logic             spec_nv;
  } f2_t;

  f2_t f2;

  always_comb begin
    wk_fexp_t                   ep;
    wk_fexp_t                   sh_raw;
    logic                       clamp_low;
    logic     [            7:0] sh;
    logic     [ACC_W+MAN_W-1:0] shifted;
    logic     [      MAN_W-1:0] mb;
    mb = f2_q.mb;
    f2.meta = f2_q.meta;
    f2.meta.br_mask = br_mask_clear(f2_q.meta.br_mask, br_update_i);
    f2.dbl = f2_q.dbl;
    f2.rm = f2_q.rm;
    f2.sp = f2_q.sp;
    f2.sc = f2_q.sc;
    f2.pp[0] = 67'(f2_q.ma) * 67'(mb[13:0]);
    f2.pp[1] = 67'(f2_q.ma) * 67'(mb[27:14]);
    f2.pp[2] = 67'(f2_q.ma) * 67'(mb[41:28]);
    f2.pp[3] = 67'(f2_q.ma) * 67'(mb[52:42]);
    // Product exponent; a product below an eighth of the smallest subnormal's ULP only
    // matters as sticky, so it is moved up to emin - 57 where the alignment window covers it.
    ep = f2_q.ea + f2_q.eb;
    f2.p_tiny = !f2_q.p_zero && (ep < (emin_of(f2_q.dbl) - 14'sd57));
    if (f2.p_tiny) ep = emin_of(f2_q.dbl) - 14'sd57;
    sh_raw = 14'sd56 + ep - f2_q.ec;
    clamp_low = f2_q.p_zero || ((sh_raw < 0) && !f2_q.c_zero);
    if (clamp_low) sh = 8'd0;
    else if (sh_raw > 14'sd161) sh = 8'(SH_MAX);
    else sh = sh_raw[7:0];
    shifted = {f2_q.mc, 108'b0, 53'b0} >> sh;
    f2.acc_c = f2_q.i2f ? {f2_q.int_mag, 97'b0} : shifted[ACC_W+MAN_W-1:MAN_W];
    f2.c_sticky = !f2_q.i2f && (shifted[MAN_W-1:0] != '0);
    if (f2_q.i2f) f2.e160 = 14'sd63;
    else if (clamp_low) f2.e160 = f2_q.ec;
    else f2.e160 = ep + 14'sd56;
    f2.spec_nan  = f2_q.spec_nan;
    f2.spec_inf  = f2_q.spec_inf;
    f2.spec_sign = f2_q.spec_sign;
    f2.spec_nv   = f2_q.spec_nv;
  end

  // ---------------------------------------------------------------------------------------
  // F3: the 106-bit product
  // ---------------------------------------------------------------------------------------
  f2_t  f3_q;
  logic f3_valid_q;
  logic f3_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f3_valid_q <= 1'b0;
    else f3_valid_q <= f2_live;
  end

  always_ff @(posedge clk_i) begin
    if (f2_live) f3_q <= f2;
  end

  assign f3_live = f3_valid_q && !op_kill(f3_q.meta.br_mask, br_update_i, flush_i);

  typedef struct packed {
    wk_fpu_meta_t     meta;
    logic             dbl;
    logic [2:0]       rm;
    logic             sp;
    logic             sc;
    logic [105:0]     prod;
    logic [ACC_W-1:0] acc_c;
    logic             c_sticky;
    wk_fexp_t         e160;
    logic             spec_nan;
    logic             spec_inf;
    logic             spec_sign;
    logic             spec_nv;
  } f3_t;

  f3_t f3;

  always_comb begin
    f3.meta = f3_q.meta;
    f3.meta.br_mask = br_mask_clear(f3_q.meta.br_mask, br_update_i);
    f3.dbl = f3_q.dbl;
    f3.rm = f3_q.rm;
    f3.sp = f3_q.sp;
    f3.sc = f3_q.sc;
    f3.prod = 106'(f3_q.pp[0]) + (106'(f3_q.pp[1]) << 14) + (106'(f3_q.pp[2]) << 28) +
        (106'(f3_q.pp[3]) << 42);
    if (f3_q.p_tiny) f3.prod = 106'd1;
    f3.acc_c = f3_q.acc_c;
    f3.c_sticky = f3_q.c_sticky;
    f3.e160 = f3_q.e160;
    f3.spec_nan = f3_q.spec_nan;
    f3.spec_inf = f3_q.spec_inf;
    f3.spec_sign = f3_q.spec_sign;
    f3.spec_nv = f3_q.spec_nv;
  end

  // ---------------------------------------------------------------------------------------
  // F4: effective add or subtract
  // ---------------------------------------------------------------------------------------
  f3_t  f4_q;
  logic f4_valid_q;
  logic f4_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f4_valid_q <= 1'b0;
    else f4_valid_q <= f3_live;
  end

  always_ff @(posedge clk_i) begin
    if (f3_live) f4_q <= f3;
  end

  assign f4_live = f4_valid_q && !op_kill(f4_q.meta.br_mask, br_update_i, flush_i);

  typedef struct packed {
    wk_fpu_meta_t     meta;
    logic             dbl;
    logic [2:0]       rm;
    logic             sp;
    logic             sc;
    logic [SUM_W-1:0] acc;        // signed
    logic             sticky;
    wk_fexp_t         e160;
    logic             spec_nan;
    logic             spec_inf;
    logic             spec_sign;
    logic             spec_nv;
  } f4_t;

  f4_t f4;

  // On subtraction with addend bits shifted out the true difference is the computed one minus
  // less than one unit: P - C - 1 plus a positive fraction, which the sticky bit stands for.
  always_comb begin
    logic [SUM_W-1:0] x;
    logic [SUM_W-1:0] y;
    logic             sub;
    sub = f4_q.sp != f4_q.sc;
    x = SUM_W'(f4_q.prod);
    y = SUM_W'(f4_q.acc_c);
    f4.meta = f4_q.meta;
    f4.meta.br_mask = br_mask_clear(f4_q.meta.br_mask, br_update_i);
    f4.dbl = f4_q.dbl;
    f4.rm = f4_q.rm;
    f4.sp = f4_q.sp;
    f4.sc = f4_q.sc;
    if (sub) f4.acc = x + ~y + SUM_W'(!f4_q.c_sticky);
    else f4.acc = x + y;
    f4.sticky = f4_q.c_sticky;
    f4.e160 = f4_q.e160;
    f4.spec_nan = f4_q.spec_nan;
    f4.spec_inf = f4_q.spec_inf;
    f4.spec_sign = f4_q.spec_sign;
    f4.spec_nv = f4_q.spec_nv;
  end

  // ---------------------------------------------------------------------------------------
  // F5: magnitude, leading-zero count, normalizing shift limited at emin
  // ---------------------------------------------------------------------------------------
  f4_t  f5_q;
  logic f5_valid_q;
  logic f5_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f5_valid_q <= 1'b0;
    else f5_valid_q <= f4_live;
  end

  always_ff @(posedge clk_i) begin
    if (f4_live) f5_q <= f4;
  end

  assign f5_live = f5_valid_q && !op_kill(f5_q.meta.br_mask, br_update_i, flush_i);

  typedef struct packed {
    wk_fpu_meta_t     meta;
    logic             dbl;
    logic [2:0]       rm;
    logic             sign;       // sign of a non-zero result
    logic             zero;       // exact zero
    logic             zero_sign;
    logic [NRM_W-1:0] nrm;
    logic             sticky;
    wk_fexp_t         e161;       // unbiased exponent of bit 161 after the shift
    logic             spec_nan;
    logic             spec_inf;
    logic             spec_sign;
    logic             spec_nv;
  } f5_t;

  f5_t f5;

  always_comb begin
    logic     [NRM_W-1:0] mag;
    logic                 neg;
    logic                 sub;
    logic     [      7:0] lz;
    wk_fexp_t             lim;
    logic     [      7:0] sh;
    sub = f5_q.sp != f5_q.sc;
    neg = f5_q.acc[SUM_W-1];
    mag = neg ? NRM_W'(~f5_q.acc + SUM_W'(1)) : f5_q.acc[NRM_W-1:0];
    lz = lzc162(mag);
    lim = f5_q.e160 + 14'sd1 - emin_of(f5_q.dbl);
    sh = (wk_fexp_t'({6'b0, lz}) < lim) ? lz : lim[7:0];
    f5.meta = f5_q.meta;
    f5.meta.br_mask = br_mask_clear(f5_q.meta.br_mask, br_update_i);
    f5.dbl = f5_q.dbl;
    f5.rm = f5_q.rm;
    f5.sign = neg ? f5_q.sc : f5_q.sp;
    f5.zero = (mag == '0) && !f5_q.sticky;
    f5.zero_sign = sub ? (f5_q.rm == 3'(RM_RDN)) : f5_q.sp;
    f5.nrm = mag << sh;
    f5.sticky = f5_q.sticky;
    f5.e161 = f5_q.e160 + 14'sd1 - wk_fexp_t'({6'b0, sh});
    f5.spec_nan = f5_q.spec_nan;
    f5.spec_inf = f5_q.spec_inf;
    f5.spec_sign = f5_q.spec_sign;
    f5.spec_nv = f5_q.spec_nv;
  end

  // ---------------------------------------------------------------------------------------
  // F6: round and pack
  // ---------------------------------------------------------------------------------------
  f5_t  f6_q;
  logic f6_valid_q;
  logic f6_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f6_valid_q <= 1'b0;
    else f6_valid_q <= f5_live;
  end

  always_ff @(posedge clk_i) begin
    if (f5_live) f6_q <= f5;
  end

  assign f6_live = f6_valid_q && !op_kill(f6_q.meta.br_mask, br_update_i, flush_i);

  always_comb begin
    wk_fres_t rnd;
    rnd = round_pack(
      f6_q.sign,
      f6_q.dbl,
      f6_q.rm,
      f6_q.nrm[NRM_W-1:NRM_W-64],
      (f6_q.nrm[NRM_W-65:0] != '0) || f6_q.sticky,
      f6_q.e161
    );
    out_o.valid = f6_live;
    out_o.meta = f6_q.meta;
    out_o.meta.br_mask = br_mask_clear(f6_q.meta.br_mask, br_update_i);
    out_o.value = rnd.value;
    out_o.flags = rnd.flags;
    if (f6_q.spec_nan) begin
      out_o.value = qnan_of(f6_q.dbl);
      out_o.flags = '0;
      out_o.flags[FLAG_NV] = f6_q.spec_nv;
    end else if (f6_q.spec_inf) begin
      out_o.value = inf_of(f6_q.dbl, f6_q.spec_sign);
      out_o.flags = '0;
    end else if (f6_q.zero) begin
      out_o.value = zero_of(f6_q.dbl, f6_q.zero_sign);
      out_o.flags = '0;
    end
  end

  assign f3_valid_o = f3_valid_q;
  assign f5_valid_o = f5_live;
  assign f5_meta_o  = f5_q.meta;
  // Fields the pipeline does not use: most of the uop, the addend's subnormal flag (the addend
  // is never normalized).
  logic unused_fma;
  assign unused_fma = ^{req_i.valid, req_i.uop, op_c.sub};

  assign busy_o = f2_valid_q || f3_valid_q || f4_valid_q || f5_valid_q || f6_valid_q;

endmodule
