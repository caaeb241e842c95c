// wk_fpu_pkg: definitions shared by the FPU paths (doc/fpu.rst, "Internal format").
// Exception-flag positions, the unpacked operand format, unpack and classify of binary32 and
// binary64 register images (with the NaN-box check), leading-zero counts, the rounding-mode
// increment rule and the round-and-pack step used by the FMA pipeline and the divider.
// Functions only: no state.
package wk_fpu_pkg;

  import wk_pkg::*;

  // fflags bit positions
  localparam int unsigned FLAG_NX = 0;
  localparam int unsigned FLAG_UF = 1;
  localparam int unsigned FLAG_OF = 2;
  localparam int unsigned FLAG_DZ = 3;
  localparam int unsigned FLAG_NV = 4;
  typedef logic [4:0] wk_fflags_t;

  localparam int unsigned MAN_W = 53;  // significand with the hidden bit (binary64)
  localparam int unsigned EXP_W = 14;  // signed unbiased exponent, with room for sums

  typedef logic signed [EXP_W-1:0] wk_fexp_t;

  localparam wk_fexp_t EMIN_D = -14'sd1022;
  localparam wk_fexp_t EMIN_S = -14'sd126;
  localparam wk_fexp_t BIAS_D = 14'sd1023;
  localparam wk_fexp_t BIAS_S = 14'sd127;

  localparam logic [63:0] QNAN_D = 64'h7ff8_0000_0000_0000;
  localparam logic [63:0] QNAN_S = 64'hffff_ffff_7fc0_0000;  // NaN-boxed
  localparam logic [31:0] BOX = 32'hffff_ffff;

  // An unpacked operand: value (-1)**sign * man * 2**(exp - 52). A binary32 significand sits
  // in man[52:29]. Subnormals have exp = emin and man[52] clear; zeros man = 0.
  typedef struct packed {
    logic             sign;
    wk_fexp_t         exp;
    logic [MAN_W-1:0] man;
    logic             zero;
    logic             sub;   // subnormal
    logic infinite;
    logic             nan;
    logic             snan;
  } wk_funp_t;

  function automatic wk_fexp_t emin_of(logic dbl);
    return dbl ? EMIN_D : EMIN_S;
  endfunction

  // The canonical NaN of a format, NaN-boxed for binary32.
  function automatic logic [63:0] qnan_of(logic dbl);
    return dbl ? QNAN_D : QNAN_S;
  endfunction

  // The 32-bit value of a binary32 register image: an improperly boxed one is the canonical NaN.
  function automatic logic [31:0] unbox(logic [63:0] v);
    return (v[63:32] == BOX) ? v[31:0] : QNAN_S[31:0];
  endfunction

  function automatic wk_funp_t unpack(logic [63:0] v, logic dbl);
    wk_funp_t        u;
    logic     [31:0] s;
    logic            exp_zero;
    logic            exp_ones;
    logic            frac_zero;
    s = unbox(v);
    u = '0;
    if (dbl) begin
      exp_zero  = (v[62:52] == '0);
      exp_ones  = (v[62:52] == '1);
      frac_zero = (v[51:0] == '0);
      u.sign    = v[63];
      u.exp     = exp_zero ? EMIN_D : (wk_fexp_t'({3'b000, v[62:52]}) - BIAS_D);
      u.man     = {!exp_zero, v[51:0]};
      u.snan    = exp_ones && !frac_zero && !v[51];
    end else begin
      exp_zero  = (s[30:23] == '0);
      exp_ones  = (s[30:23] == '1);
      frac_zero = (s[22:0] == '0);
      u.sign    = s[31];
      u.exp     = exp_zero ? EMIN_S : (wk_fexp_t'({6'b000000, s[30:23]}) - BIAS_S);
      u.man     = {!exp_zero, s[22:0], 29'b0};
      u.snan    = exp_ones && !frac_zero && !s[22];
    end
    u.zero = exp_zero && frac_zero;
    u.sub = exp_zero && !frac_zero;
    u.infinite = exp_ones && frac_zero;
    u.nan = exp_ones && !frac_zero;
    return u;
  endfunction

  // Leading-zero counts (all-zero input: the width). Each is a binary tree of count
  // multiplexers, log2 of the padded width levels deep (6 for 53 bits, 8 for 162): a node's
  // count is its upper half's when that half holds a one, else half the node's width plus its
  // lower half's. The input is padded below with a one and zeros, so an all-zero input counts
  // its own width and the tree never sees an all-zero word.
  localparam int unsigned LZC64_LEVELS = 6;
  localparam int unsigned LZC256_LEVELS = 8;

  function automatic logic [LZC64_LEVELS-1:0] lzc64(logic [63:0] v);
    logic [63:0]                   zero;
    logic [63:0][LZC64_LEVELS-1:0] cnt;
    zero = ~v;
    cnt  = '0;
    for (int unsigned l = 1; l <= LZC64_LEVELS; l++) begin
      for (int unsigned k = 0; k < (64 >> l); k++) begin
        if (zero[2*k+1]) cnt[k] = cnt[2*k] | LZC64_LEVELS'(1 << (l - 1));
        else cnt[k] = cnt[2*k+1];
        zero[k] = zero[2*k+1] && zero[2*k];
      end
    end
    return cnt[0];
  endfunction

  function automatic logic [LZC256_LEVELS-1:0] lzc256(logic [255:0] v);
    logic [255:0]                    zero;
    logic [255:0][LZC256_LEVELS-1:0] cnt;
    zero = ~v;
    cnt  = '0;
    for (int unsigned l = 1; l <= LZC256_LEVELS; l++) begin
      for (int unsigned k = 0; k < (256 >> l); k++) begin
        if (zero[2*k+1]) cnt[k] = cnt[2*k] | LZC256_LEVELS'(1 << (l - 1));
        else cnt[k] = cnt[2*k+1];
        zero[k] = zero[2*k+1] && zero[2*k];
      end
    end
    return cnt[0];
  endfunction

  function automatic logic [5:0] lzc53(logic [52:0] v);
    return lzc64({v, 1'b1, 10'b0});
  endfunction

  function automatic logic [7:0] lzc162(logic [161:0] v);
    return lzc256({v, 1'b1, 93'b0});
  endfunction

  // Rounding increment of a magnitude with least significant bit lsb, round bit rnd and
  // sticky bit stk. A reserved mode cannot reach here (decode makes it illegal): RNE.
  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic rnd, logic stk);
    case (rm)
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign && (rnd || stk);
      RM_RUP:  return !sign && (rnd || stk);
      RM_RMM:  return rnd;
      default: return rnd && (stk || lsb);
    endcase
  endfunction

  typedef struct packed {
    logic [63:0] value;  // NaN-boxed for binary32
    wk_fflags_t  flags;
  } wk_fres_t;

  // Round and pack a non-zero finite magnitude n (bit 63 the hidden-bit position) with sticky
  // bit st below it and e63 the unbiased exponent of bit 63. n[63] clear means a subnormal
  // result and then e63 is emin of the format. Binary64 keeps n[63:11], binary32 n[63:40].
  // The biased exponent minus one is added to the significand, so a carry out of the
  // significand, or a subnormal rounding up to 2**emin, increments the exponent. Tininess is
  // detected after rounding: the value rounded at the normal precision stays below 2**emin.
  function automatic wk_fres_t round_pack(logic sign, logic dbl, logic [2:0] rm, logic [63:0] n,
                                          logic st, wk_fexp_t e63);
    wk_fres_t        r;
    logic     [65:0] sig;
    logic     [65:0] base;
    logic     [65:0] sum0;
    logic     [65:0] sum1;
    logic     [65:0] sum;
    logic            lsb;
    logic            rnd;
    logic            stk;
    logic            t_all1;
    logic            t_up;
    logic            inc;
    logic            tiny;
    logic            ovf;
    logic            to_max;
    wk_fexp_t        ebm1;
    logic     [13:0] exp_field;
    if (dbl) begin
      sig    = {13'b0, n[63:11]};
      lsb    = n[11];
      rnd    = n[10];
      stk    = (n[9:0] != '0) || st;
      t_all1 = (n[62:11] == '1) && n[10];
      t_up   = round_up(rm, sign, n[10], n[9], (n[8:0] != '0) || st);
      ebm1   = e63 + BIAS_D - 14'sd1;
      base   = {ebm1, 52'b0};
    end else begin
      sig    = {42'b0, n[63:40]};
      lsb    = n[40];
      rnd    = n[39];
      stk    = (n[38:0] != '0) || st;
      t_all1 = (n[62:40] == '1) && n[39];
      t_up   = round_up(rm, sign, n[39], n[38], (n[37:0] != '0) || st);
      ebm1   = e63 + BIAS_S - 14'sd1;
      base   = {29'b0, ebm1, 23'b0};
    end
    // Both candidate sums are formed while the increment is decided.
    inc = round_up(rm, sign, lsb, rnd, stk);
    sum0 = base + sig;
    sum1 = base + sig + 66'd1;
    sum = inc ? sum1 : sum0;
    exp_field = dbl ? sum[65:52] : sum[36:23];
    ovf = dbl ? (exp_field >= 14'd2047) : (exp_field >= 14'd255);
    tiny = !n[63] && !(t_all1 && t_up);
    to_max = (rm == RM_RTZ) || ((rm == RM_RDN) && !sign) || ((rm == RM_RUP) && sign);
    r.flags = '0;
    r.flags[FLAG_NX] = rnd || stk || ovf;
    r.flags[FLAG_OF] = ovf;
    r.flags[FLAG_UF] = tiny && (rnd || stk);
    if (dbl) begin
      if (ovf) r.value = {sign, to_max ? 63'h7fef_ffff_ffff_ffff : 63'h7ff0_0000_0000_0000};
      else r.value = {sign, sum[62:0]};
    end else begin
      if (ovf) r.value = {BOX, sign, to_max ? 31'h7f7f_ffff : 31'h7f80_0000};
      else r.value = {BOX, sign, sum[30:0]};
    end
    return r;
  endfunction

  // Signed zero and infinity of a format.
  function automatic logic [63:0] zero_of(logic dbl, logic sign);
    return dbl ? {sign, 63'b0} : {BOX, sign, 31'b0};
  endfunction

  function automatic logic [63:0] inf_of(logic dbl, logic sign);
    return dbl ? {sign, 63'h7ff0_0000_0000_0000} : {BOX, sign, 31'h7f80_0000};
  endfunction

  // Payload of an op in an FPU stage that the result bus and the ROB need.
  typedef struct packed {
    wk_rob_ptr_t rob_ptr;
    wk_br_mask_t br_mask;
    logic        rd_we;
    logic        rd_fp;
    wk_preg_t    pdst;
  } wk_fpu_meta_t;

  // A path's result, in the cycle before the result register.
  typedef struct packed {
    logic         valid;
    wk_fpu_meta_t meta;
    logic [63:0]  value;
    wk_fflags_t   flags;
  } wk_fpu_out_t;

endpackage
