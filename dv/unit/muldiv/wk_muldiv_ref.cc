// Reference model of the RV64M multiply and divide operations, for the muldiv unit test.
// Written from "The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA", chapter "M
// Extension for Integer Multiplication and Division": MUL gives the low XLEN bits of the
// product, MULH/MULHSU/MULHU the high XLEN bits of the signed x signed, signed x unsigned and
// unsigned x unsigned products, MULW the low 32 bits sign-extended; division rounds towards
// zero, the remainder has the sign of the dividend; division by zero gives a quotient of all
// ones and the dividend as remainder; signed overflow (most negative / -1) gives the dividend
// as quotient and zero as remainder; the W forms work on the low 32 bits and sign-extend.
#include <cstdint>

#include "svdpi.h"

// Operation numbers: the values of the micro-op format's operation enumeration.
enum {
  REF_MUL = 32,
  REF_MULH = 33,
  REF_MULHSU = 34,
  REF_MULHU = 35,
  REF_DIV = 36,
  REF_DIVU = 37,
  REF_REM = 38,
  REF_REMU = 39
};

static uint64_t sext32(uint32_t x) { return (uint64_t)(int64_t)(int32_t)x; }

static uint64_t mul64(uint32_t op, uint64_t a, uint64_t b) {
  switch (op) {
    case REF_MUL:
      return a * b;
    case REF_MULH:
      return (uint64_t)(((__int128)(int64_t)a * (__int128)(int64_t)b) >> 64);
    case REF_MULHSU:
      return (uint64_t)(((__int128)(int64_t)a * (__int128)b) >> 64);
    case REF_MULHU:
      return (uint64_t)(((unsigned __int128)a * (unsigned __int128)b) >> 64);
    default:
      return 0;
  }
}

static uint64_t div64(uint32_t op, uint64_t a, uint64_t b) {
  int64_t sa = (int64_t)a;
  int64_t sb = (int64_t)b;
  switch (op) {
    case REF_DIV:
      if (b == 0) return ~(uint64_t)0;
      if (sa == INT64_MIN && sb == -1) return a;
      return (uint64_t)(sa / sb);
    case REF_DIVU:
      if (b == 0) return ~(uint64_t)0;
      return a / b;
    case REF_REM:
      if (b == 0) return a;
      if (sa == INT64_MIN && sb == -1) return 0;
      return (uint64_t)(sa % sb);
    case REF_REMU:
      if (b == 0) return a;
      return a % b;
    default:
      return 0;
  }
}

static uint64_t div32(uint32_t op, uint64_t a, uint64_t b) {
  uint32_t ua = (uint32_t)a;
  uint32_t ub = (uint32_t)b;
  int32_t sa = (int32_t)ua;
  int32_t sb = (int32_t)ub;
  switch (op) {
    case REF_DIV:
      if (ub == 0) return ~(uint64_t)0;
      if (sa == INT32_MIN && sb == -1) return sext32(ua);
      return sext32((uint32_t)(sa / sb));
    case REF_DIVU:
      if (ub == 0) return ~(uint64_t)0;
      return sext32(ua / ub);
    case REF_REM:
      if (ub == 0) return sext32(ua);
      if (sa == INT32_MIN && sb == -1) return 0;
      return sext32((uint32_t)(sa % sb));
    case REF_REMU:
      if (ub == 0) return sext32(ua);
      return sext32(ua % ub);
    default:
      return 0;
  }
}

extern "C" uint64_t wk_ref_muldiv(uint32_t op, svBit word, uint64_t a, uint64_t b);
extern "C" uint32_t wk_ref_div_iters(uint32_t op, svBit word, uint64_t a, uint64_t b);

// Result of operation op (word: the W form) on operands a and b.
uint64_t wk_ref_muldiv(uint32_t op, svBit word, uint64_t a, uint64_t b) {
  if (op >= REF_DIV) return word ? div32(op, a, b) : div64(op, a, b);
  if (word) return sext32((uint32_t)(a * b));  // MULW
  return mul64(op, a, b);
}

// Quotient bits the divider computes per the iteration rule of the execution-unit section:
// s = nN - nD + 1 with nN, nD the significant bits of the magnitudes, 0 for a zero divisor or
// a dividend below the divisor.
uint32_t wk_ref_div_iters(uint32_t op, svBit word, uint64_t a, uint64_t b) {
  int is_signed = (op == REF_DIV || op == REF_REM);
  uint64_t ea = a;
  uint64_t eb = b;
  if (word) {
    ea = is_signed ? sext32((uint32_t)a) : (uint64_t)(uint32_t)a;
    eb = is_signed ? sext32((uint32_t)b) : (uint64_t)(uint32_t)b;
  }
  uint64_t ma = (is_signed && (int64_t)ea < 0) ? (uint64_t)0 - ea : ea;
  uint64_t mb = (is_signed && (int64_t)eb < 0) ? (uint64_t)0 - eb : eb;
  uint32_t na = 0;
  uint32_t nb = 0;
  for (uint64_t v = ma; v != 0; v >>= 1) na++;
  for (uint64_t v = mb; v != 0; v >>= 1) nb++;
  if (mb == 0 || na < nb) return 0;
  return na - nb + 1;
}
