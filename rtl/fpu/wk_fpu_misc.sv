// wk_fpu_misc: the short FP pipeline, stages S1 (at F1) and S2, one op per cycle.
// fsgnj, fsgnjn, fsgnjx, fmin, fmax, feq, flt, fle, fclass, fmv.x.w/d, fmv.w/d.x and the
// conversions to integer (w, wu, l, lu from binary32 and binary64) with their flags
// (doc/fpu.rst, "Short pipeline"). S1: unpack, sign injection, magnitude compare, classify,
// moves, and for conversions the shift into integer part, round and sticky bits with the
// increment decision; S2: the conversion's increment or negation, range check and invalid
// results. out_o is combinational in S2 (wk_fpu registers it onto the result bus): an op at S1
// in cycle t is on the bus in t+2. Both stages drop ops killed by mask or flush.
module wk_fpu_misc
  import wk_pkg::*;
  import wk_isu_pkg::*;
  import wk_fpu_pkg::*;
(
    input  logic                clk_i,        // clock
    input  logic                rst_ni,       // reset, active low
    // S1
    input  logic                valid_i,      // an op enters (kills of this cycle applied)
    input  wk_exec_req_t        req_i,        // op and operands
    input  logic          [2:0] frm_i,        // frm, for the dynamic rounding mode
    // Recovery
    input  wk_br_update_t       br_update_i,  // mask clear, kill
    input  logic                flush_i,      // kill everything
    // Status
    output logic                busy_o,       // S2 holds an op
    // S2
    output wk_fpu_out_t         out_o         // result of the op in S2
);

  typedef struct packed {
    wk_fpu_meta_t meta;
    logic         cvt;       // conversion to integer: finished in S2
    logic [63:0]  value;     // result of the other ops
    wk_fflags_t   flags;
    // Conversion to integer
    logic         word;
    logic         unsgn;
    logic         sign;
    logic         nan;
    logic         big;       // infinity or exponent above 63
    logic [63:0]  int_part;
    logic         inc;
    logic         inexact;
  } s1_t;

  s1_t             s1;

  // ---------------------------------------------------------------------------------------
  // S1
  // ---------------------------------------------------------------------------------------
  wk_funp_t        ua;
  wk_funp_t        ub;
  logic            dbl;
  logic     [63:0] va;  // operand values after the NaN-box check (binary32 in [31:0])
  logic     [63:0] vb;
  logic            lt;  // a < b, neither a NaN
  logic            eq;  // a == b, neither a NaN
  logic     [ 2:0] rm;

  assign dbl = req_i.uop.fp_dbl;
  assign ua  = unpack(req_i.rs1, dbl);
  assign ub  = unpack(req_i.rs2, dbl);
  assign va  = dbl ? req_i.rs1 : {32'b0, unbox(req_i.rs1)};
  assign vb  = dbl ? req_i.rs2 : {32'b0, unbox(req_i.rs2)};
  assign rm  = (req_i.uop.rm == 3'(RM_DYN)) ? frm_i : req_i.uop.rm;

  // Compare of the magnitudes as integers (exponent and fraction are ordered), then signs.
  always_comb begin
    logic [62:0] mag_a;
    logic [62:0] mag_b;
    logic        mag_lt;
    logic        both_zero;
    mag_a = dbl ? va[62:0] : {32'b0, va[30:0]};
    mag_b = dbl ? vb[62:0] : {32'b0, vb[30:0]};
    mag_lt = mag_a < mag_b;
    both_zero = ua.zero && ub.zero;
    eq = (mag_a == mag_b) && ((ua.sign == ub.sign) || both_zero);
    if (ua.sign != ub.sign) lt = ua.sign && !both_zero;
    else if (ua.sign) lt = !mag_lt && (mag_a != mag_b);
    else lt = mag_lt;
  end

  function automatic logic [63:0] box_of(logic d, logic [63:0] v);
    return d ? v : {BOX, v[31:0]};
  endfunction

  always_comb begin
    logic         any_nan;
    logic         any_snan;
    logic         sgn;
    logic [  9:0] cls;
    logic         a_sel;  // min/max picks a
    logic [ 63:0] w;
    logic [  7:0] rsh;
    logic [129:0] t;
    any_nan = ua.nan || ub.nan;
    any_snan = ua.snan || ub.snan;
    s1 = '0;
    s1.meta.rob_ptr = req_i.uop.rob_ptr;
    s1.meta.br_mask = br_mask_clear(req_i.uop.br_mask, br_update_i);
    s1.meta.rd_we = req_i.uop.rd_we;
    s1.meta.rd_fp = req_i.uop.rd_fp;
    s1.meta.pdst = req_i.uop.pdst;
    // Sign injection
    case (req_i.uop.op)
      OP_FSGNJN: sgn = !ub.sign;
      OP_FSGNJX: sgn = ua.sign ^ ub.sign;
      default:   sgn = ub.sign;
    endcase
    // Classify
    cls = '0;
    cls[0] = ua.sign && ua.infinite;
    cls[1] = ua.sign && !ua.infinite && !ua.nan && !ua.zero && !ua.sub;
    cls[2] = ua.sign && ua.sub;
    cls[3] = ua.sign && ua.zero;
    cls[4] = !ua.sign && ua.zero;
    cls[5] = !ua.sign && ua.sub;
    cls[6] = !ua.sign && !ua.infinite && !ua.nan && !ua.zero && !ua.sub;
    cls[7] = !ua.sign && ua.infinite;
    cls[8] = ua.snan;
    cls[9] = ua.nan && !ua.snan;
    // minimumNumber / maximumNumber: -0 below +0
    if (req_i.uop.op == OP_FMIN) a_sel = lt || (eq && ua.sign);
    else a_sel = !lt && !(eq && ua.sign);
    case (req_i.uop.op)
      OP_FSGNJ, OP_FSGNJN, OP_FSGNJX: begin
        s1.value = dbl ? {sgn, va[62:0]} : {BOX, sgn, va[30:0]};
      end
      OP_FMIN, OP_FMAX: begin
        if (ua.nan && ub.nan) s1.value = qnan_of(dbl);
        else if (ua.nan) s1.value = box_of(dbl, vb);
        else if (ub.nan) s1.value = box_of(dbl, va);
        else s1.value = box_of(dbl, a_sel ? va : vb);
        s1.flags[FLAG_NV] = any_snan;
      end
      OP_FEQ: begin
        s1.value = 64'(!any_nan && eq);
        s1.flags[FLAG_NV] = any_snan;
      end
      OP_FLT: begin
        s1.value = 64'(!any_nan && lt);
        s1.flags[FLAG_NV] = any_nan;
      end
      OP_FLE: begin
        s1.value = 64'(!any_nan && (lt || eq));
        s1.flags[FLAG_NV] = any_nan;
      end
      OP_FCLASS: s1.value = 64'(cls);
      OP_FMV_F2X: s1.value = dbl ? req_i.rs1 : {{32{req_i.rs1[31]}}, req_i.rs1[31:0]};
      OP_FMV_X2F: s1.value = box_of(dbl, req_i.rs1);
      default: s1.value = '0;
    endcase
    // Conversion to integer: {man, 11 zeros} is the value times 2**(63 - exp); the shift right
    // by 63 - exp (at most 66: below that everything is sticky) gives the integer part, the
    // round bit and the sticky bit.
    s1.cvt = (req_i.uop.op == OP_FCVT_F2I);
    s1.word = req_i.uop.word;
    s1.unsgn = req_i.uop.fcvt_unsigned;
    s1.sign = ua.sign;
    s1.nan = ua.nan;
    s1.big = ua.infinite || (!ua.nan && (ua.exp > 14'sd63));
    w = {ua.man, 11'b0};
    if (ua.exp > 14'sd63) rsh = 8'd0;
    else if (ua.exp < -14'sd3) rsh = 8'd66;
    else rsh = 8'(14'sd63 - ua.exp);
    t = {w, 66'b0} >> rsh;
    s1.int_part = t[129:66];
    s1.inexact = t[65] || (t[64:0] != '0);
    s1.inc = round_up(rm, ua.sign, t[66], t[65], t[64:0] != '0);
  end

  // ---------------------------------------------------------------------------------------
  // S2
  // ---------------------------------------------------------------------------------------
  s1_t  s2_q;
  logic s2_valid_q;
  logic s2_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else s2_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) s2_q <= s1;
  end

  assign s2_live = s2_valid_q && !op_kill(s2_q.meta.br_mask, br_update_i, flush_i);

  // Conversion: magnitude after rounding, range check, result.
  always_comb begin
    logic [64:0] mag;
    logic [64:0] lim_pos;
    logic [64:0] lim_neg;
    logic        ovf;
    logic        inv;
    logic [63:0] val;
    logic [63:0] max_v;
    logic [63:0] min_v;
    mag = {1'b0, s2_q.int_part} + 65'(s2_q.inc);
    case ({
      s2_q.word, s2_q.unsgn
    })
      2'b00: begin
        lim_pos = 65'h0_7fff_ffff_ffff_ffff;
        lim_neg = 65'h0_8000_0000_0000_0000;
        max_v   = 64'h7fff_ffff_ffff_ffff;
        min_v   = 64'h8000_0000_0000_0000;
      end
      2'b01: begin
        lim_pos = 65'h0_ffff_ffff_ffff_ffff;
        lim_neg = '0;
        max_v   = 64'hffff_ffff_ffff_ffff;
        min_v   = '0;
      end
      2'b10: begin
        lim_pos = 65'h0_0000_0000_7fff_ffff;
        lim_neg = 65'h0_0000_0000_8000_0000;
        max_v   = 64'h0000_0000_7fff_ffff;
        min_v   = 64'hffff_ffff_8000_0000;
      end
      default: begin
        lim_pos = 65'h0_0000_0000_ffff_ffff;
        lim_neg = '0;
        max_v   = 64'hffff_ffff_ffff_ffff;
        min_v   = '0;
      end
    endcase
    ovf = s2_q.big || (s2_q.sign ? (mag > lim_neg) : (mag > lim_pos));
    inv = s2_q.nan || ovf;
    // Two's complement of int_part + inc is ~int_part + !inc.
    val = s2_q.sign ? (~s2_q.int_part + 64'(!s2_q.inc)) : (s2_q.int_part + 64'(s2_q.inc));
    if (s2_q.word) val = {{32{val[31]}}, val[31:0]};
    out_o.valid = s2_live;
    out_o.meta = s2_q.meta;
    out_o.meta.br_mask = br_mask_clear(s2_q.meta.br_mask, br_update_i);
    out_o.value = s2_q.value;
    out_o.flags = s2_q.flags;
    if (s2_q.cvt) begin
      out_o.flags = '0;
      if (inv) begin
        out_o.value = (s2_q.sign && !s2_q.nan) ? min_v : max_v;
        out_o.flags[FLAG_NV] = 1'b1;
      end else begin
        out_o.value = val;
        out_o.flags[FLAG_NX] = s2_q.inexact;
      end
    end
  end

  assign busy_o = s2_valid_q;

  // Fields the short pipeline does not use: rs3, most of the uop, the rest of rs2's classes.
  logic unused_misc;
  assign unused_misc = ^{req_i.valid, req_i.rs3, req_i.uop, ub};

endmodule
