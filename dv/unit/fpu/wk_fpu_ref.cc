// Reference model of the RV64 F and D operations for the FPU unit test, called through DPI-C.
// Arithmetic, rounding and flags come from Berkeley SoftFloat as built into the Spike package
// (its RISC-V specialization: the canonical NaN is the default NaN and every NaN result is
// it; tininess after rounding; the RISC-V integer results of an invalid conversion). The
// RISC-V rules around it are written here from "The RISC-V Instruction Set Manual, Volume I:
// Unprivileged ISA", chapters "F" and "D" Standard Extensions: NaN-boxing of binary32 values
// in the 64-bit registers (an improperly boxed input is the canonical NaN), the sign forms of
// the fused multiply-adds, FMIN/FMAX as minimumNumber/maximumNumber (version 2.2: -0 below
// +0, one NaN operand gives the other, two give the canonical NaN, NV for a signaling NaN),
// FEQ quiet and FLT/FLE signaling, FCLASS, FMV without the box check on FMV.X.W, and the
// sign extension of every 32-bit integer result.
#include <cstdint>

#include "svdpi.h"

extern "C" {
#include "softfloat.h"
}

// Operation numbers: the values of the micro-op format's operation enumeration.
enum {
  REF_FADD = 72,
  REF_FSUB = 73,
  REF_FMUL = 74,
  REF_FDIV = 75,
  REF_FSQRT = 76,
  REF_FMADD = 77,
  REF_FMSUB = 78,
  REF_FNMSUB = 79,
  REF_FNMADD = 80,
  REF_FSGNJ = 81,
  REF_FSGNJN = 82,
  REF_FSGNJX = 83,
  REF_FMIN = 84,
  REF_FMAX = 85,
  REF_FCVT_F2I = 86,
  REF_FCVT_I2F = 87,
  REF_FCVT_F2F = 88,
  REF_FMV_F2X = 89,
  REF_FMV_X2F = 90,
  REF_FEQ = 91,
  REF_FLT = 92,
  REF_FLE = 93,
  REF_FCLASS = 94
};

static const uint32_t QNAN32 = 0x7fc00000u;
static const uint64_t QNAN64 = 0x7ff8000000000000ull;
static const uint64_t BOX = 0xffffffff00000000ull;

static uint64_t sext32(uint32_t x) { return (uint64_t)(int64_t)(int32_t)x; }
static uint64_t box(uint32_t x) { return BOX | x; }
// The binary32 value a register holds: its low half if NaN-boxed, else the canonical NaN.
static uint32_t unbox(uint64_t r) { return ((r & BOX) == BOX) ? (uint32_t)r : QNAN32; }

static float32_t f32(uint32_t v) {
  float32_t f;
  f.v = v;
  return f;
}
static float64_t f64(uint64_t v) {
  float64_t f;
  f.v = v;
  return f;
}

static bool nan32(uint32_t v) { return ((v >> 23) & 0xff) == 0xff && (v & 0x7fffff) != 0; }
static bool snan32(uint32_t v) { return nan32(v) && !((v >> 22) & 1); }
static bool nan64(uint64_t v) {
  return ((v >> 52) & 0x7ff) == 0x7ff && (v & 0xfffffffffffffull) != 0;
}
static bool snan64(uint64_t v) { return nan64(v) && !((v >> 51) & 1); }

// FCLASS bit positions: 0 -inf, 1 negative normal, 2 negative subnormal, 3 -0, 4 +0,
// 5 positive subnormal, 6 positive normal, 7 +inf, 8 signaling NaN, 9 quiet NaN.
static uint64_t classify(bool sign, bool exp_max, bool exp_zero, bool frac_zero, bool quiet) {
  if (exp_max) {
    if (frac_zero) return sign ? 1u << 0 : 1u << 7;
    return quiet ? 1u << 9 : 1u << 8;
  }
  if (exp_zero) {
    if (frac_zero) return sign ? 1u << 3 : 1u << 4;
    return sign ? 1u << 2 : 1u << 5;
  }
  return sign ? 1u << 1 : 1u << 6;
}

// Minimum or maximum, RISC-V 2.2 rules, on raw encodings of one format.
template <typename T>
static T minmax(bool is_max, T a, T b, bool a_nan, bool b_nan, bool any_snan, bool lt_ab,
                bool eq_ab, bool a_neg, T qnan) {
  if (any_snan) softfloat_raiseFlags(softfloat_flag_invalid);
  if (a_nan && b_nan) return qnan;
  if (a_nan) return b;
  if (b_nan) return a;
  if (eq_ab) {  // equal values: only the zeros differ (-0 is below +0)
    bool a_first = is_max ? !a_neg : a_neg;
    return a_first ? a : b;
  }
  bool a_first = is_max ? !lt_ab : lt_ab;
  return a_first ? a : b;
}

static uint64_t ref32(uint32_t op, bool word, bool uns, uint64_t ra, uint64_t rb, uint64_t rc) {
  uint32_t a = unbox(ra);
  uint32_t b = unbox(rb);
  uint32_t c = unbox(rc);
  const uint32_t sgn = 0x80000000u;
  switch (op) {
    case REF_FADD:
      return box(f32_add(f32(a), f32(b)).v);
    case REF_FSUB:
      return box(f32_sub(f32(a), f32(b)).v);
    case REF_FMUL:
      return box(f32_mul(f32(a), f32(b)).v);
    case REF_FDIV:
      return box(f32_div(f32(a), f32(b)).v);
    case REF_FSQRT:
      return box(f32_sqrt(f32(a)).v);
    case REF_FMADD:
      return box(f32_mulAdd(f32(a), f32(b), f32(c)).v);
    case REF_FMSUB:
      return box(f32_mulAdd(f32(a), f32(b), f32(c ^ sgn)).v);
    case REF_FNMSUB:
      return box(f32_mulAdd(f32(a ^ sgn), f32(b), f32(c)).v);
    case REF_FNMADD:
      return box(f32_mulAdd(f32(a ^ sgn), f32(b), f32(c ^ sgn)).v);
    case REF_FSGNJ:
      return box((a & ~sgn) | (b & sgn));
    case REF_FSGNJN:
      return box((a & ~sgn) | (~b & sgn));
    case REF_FSGNJX:
      return box(a ^ (b & sgn));
    case REF_FMIN:
    case REF_FMAX: {
      bool lt = !nan32(a) && !nan32(b) && f32_lt_quiet(f32(a), f32(b));
      bool eq = !nan32(a) && !nan32(b) && f32_eq(f32(a), f32(b));
      return box(minmax<uint32_t>(op == REF_FMAX, a, b, nan32(a), nan32(b),
                                  snan32(a) || snan32(b), lt, eq, (a & sgn) != 0, QNAN32));
    }
    case REF_FCVT_F2I:
      if (word) {
        return uns ? sext32(f32_to_ui32(f32(a), softfloat_roundingMode, true))
                   : sext32((uint32_t)f32_to_i32(f32(a), softfloat_roundingMode, true));
      }
      return uns ? f32_to_ui64(f32(a), softfloat_roundingMode, true)
                 : (uint64_t)f32_to_i64(f32(a), softfloat_roundingMode, true);
    case REF_FCVT_I2F:  // integer source in ra (the integer register)
      if (word) {
        return box(uns ? ui32_to_f32((uint32_t)ra).v : i32_to_f32((int32_t)(uint32_t)ra).v);
      }
      return box(uns ? ui64_to_f32(ra).v : i64_to_f32((int64_t)ra).v);
    case REF_FCVT_F2F:  // fcvt.s.d: the source is binary64
      return box(f64_to_f32(f64(ra)).v);
    case REF_FMV_F2X:  // fmv.x.w: bits 31 to 0, no box check
      return sext32((uint32_t)ra);
    case REF_FMV_X2F:
      return box((uint32_t)ra);
    case REF_FEQ:
      return f32_eq(f32(a), f32(b)) ? 1 : 0;
    case REF_FLT:
      return f32_lt(f32(a), f32(b)) ? 1 : 0;
    case REF_FLE:
      return f32_le(f32(a), f32(b)) ? 1 : 0;
    case REF_FCLASS:
      return classify((a & sgn) != 0, ((a >> 23) & 0xff) == 0xff, ((a >> 23) & 0xff) == 0,
                      (a & 0x7fffff) == 0, ((a >> 22) & 1) != 0);
    default:
      return 0xdeadbeefdeadbeefull;
  }
}

static uint64_t ref64(uint32_t op, bool word, bool uns, uint64_t a, uint64_t b, uint64_t c) {
  const uint64_t sgn = 0x8000000000000000ull;
  switch (op) {
    case REF_FADD:
      return f64_add(f64(a), f64(b)).v;
    case REF_FSUB:
      return f64_sub(f64(a), f64(b)).v;
    case REF_FMUL:
      return f64_mul(f64(a), f64(b)).v;
    case REF_FDIV:
      return f64_div(f64(a), f64(b)).v;
    case REF_FSQRT:
      return f64_sqrt(f64(a)).v;
    case REF_FMADD:
      return f64_mulAdd(f64(a), f64(b), f64(c)).v;
    case REF_FMSUB:
      return f64_mulAdd(f64(a), f64(b), f64(c ^ sgn)).v;
    case REF_FNMSUB:
      return f64_mulAdd(f64(a ^ sgn), f64(b), f64(c)).v;
    case REF_FNMADD:
      return f64_mulAdd(f64(a ^ sgn), f64(b), f64(c ^ sgn)).v;
    case REF_FSGNJ:
      return (a & ~sgn) | (b & sgn);
    case REF_FSGNJN:
      return (a & ~sgn) | (~b & sgn);
    case REF_FSGNJX:
      return a ^ (b & sgn);
    case REF_FMIN:
    case REF_FMAX: {
      bool lt = !nan64(a) && !nan64(b) && f64_lt_quiet(f64(a), f64(b));
      bool eq = !nan64(a) && !nan64(b) && f64_eq(f64(a), f64(b));
      return minmax<uint64_t>(op == REF_FMAX, a, b, nan64(a), nan64(b), snan64(a) || snan64(b),
                              lt, eq, (a & sgn) != 0, QNAN64);
    }
    case REF_FCVT_F2I:
      if (word) {
        return uns ? sext32(f64_to_ui32(f64(a), softfloat_roundingMode, true))
                   : sext32((uint32_t)f64_to_i32(f64(a), softfloat_roundingMode, true));
      }
      return uns ? f64_to_ui64(f64(a), softfloat_roundingMode, true)
                 : (uint64_t)f64_to_i64(f64(a), softfloat_roundingMode, true);
    case REF_FCVT_I2F:
      if (word) {
        return uns ? ui32_to_f64((uint32_t)a).v : i32_to_f64((int32_t)(uint32_t)a).v;
      }
      return uns ? ui64_to_f64(a).v : i64_to_f64((int64_t)a).v;
    case REF_FCVT_F2F:  // fcvt.d.s: the source is a NaN-boxed binary32
      return f32_to_f64(f32(unbox(a))).v;
    case REF_FMV_F2X:
    case REF_FMV_X2F:
      return a;
    case REF_FEQ:
      return f64_eq(f64(a), f64(b)) ? 1 : 0;
    case REF_FLT:
      return f64_lt(f64(a), f64(b)) ? 1 : 0;
    case REF_FLE:
      return f64_le(f64(a), f64(b)) ? 1 : 0;
    case REF_FCLASS:
      return classify((a & sgn) != 0, ((a >> 52) & 0x7ff) == 0x7ff, ((a >> 52) & 0x7ff) == 0,
                      (a & 0xfffffffffffffull) == 0, ((a >> 51) & 1) != 0);
    default:
      return 0xdeadbeefdeadbeefull;
  }
}

// One operation: op (operation enumeration), dbl (the format field of the micro-op), word and
// uns (integer side of a conversion), rm the rounding mode after the dynamic-mode lookup
// (0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM). Returns the result register value; *flags gets NV DZ
// OF UF NX in bits 4 to 0.
extern "C" uint64_t wk_fpu_ref(uint32_t op, svBit dbl, svBit word, svBit uns, uint32_t rm,
                               uint64_t a, uint64_t b, uint64_t c, uint32_t* flags) {
  softfloat_roundingMode = (uint_fast8_t)rm;
  softfloat_detectTininess = softfloat_tininess_afterRounding;
  softfloat_exceptionFlags = 0;
  uint64_t r = dbl ? ref64(op, word, uns, a, b, c) : ref32(op, word, uns, a, b, c);
  // SoftFloat's flag bits are the RISC-V fflags bits (inexact 1, underflow 2, overflow 4,
  // infinite 8, invalid 16).
  *flags = softfloat_exceptionFlags & 0x1f;
  return r;
}
