// Retire record helpers: see wk_retire_rec.h.
#include "wk_retire_rec.h"

#include <cinttypes>
#include <cstdio>

uint32_t wk_retire_rec::flags() const {
  return (trap ? WK_REC_TRAP : 0) | (interrupt ? WK_REC_INTERRUPT : 0) |
         (rd_we ? WK_REC_RD_WE : 0) | (frd_we ? WK_REC_FRD_WE : 0) |
         (mem_valid ? WK_REC_MEM_VALID : 0) | (mem_we ? WK_REC_MEM_WE : 0) |
         ((fflags & 0x1F) << WK_REC_FFLAGS_LSB);
}

void wk_retire_rec::set_flags(uint32_t f) {
  trap = f & WK_REC_TRAP;
  interrupt = f & WK_REC_INTERRUPT;
  rd_we = f & WK_REC_RD_WE;
  frd_we = f & WK_REC_FRD_WE;
  mem_valid = f & WK_REC_MEM_VALID;
  mem_we = f & WK_REC_MEM_WE;
  fflags = (f >> WK_REC_FFLAGS_LSB) & 0x1F;
}

std::string wk_format_rec(uint64_t cycle, const wk_retire_rec &r, bool nondet) {
  char buf[320];
  int n = 0;
  const bool rvc = (r.insn & 3) != 3;
  n += std::snprintf(buf + n, sizeof(buf) - n, "%10" PRIu64 " %u 0x%016" PRIx64, cycle, r.priv,
                     r.pc);
  if (rvc)
    n += std::snprintf(buf + n, sizeof(buf) - n, " (0x%04x)", r.insn & 0xFFFF);
  else
    n += std::snprintf(buf + n, sizeof(buf) - n, " (0x%08x)", r.insn);
  if (r.trap) {
    n += std::snprintf(buf + n, sizeof(buf) - n, " %s 0x%016" PRIx64 " 0x%016" PRIx64,
                       r.interrupt ? "interrupt" : "trap", r.cause, r.tval);
  }
  if (r.rd_we)
    n += std::snprintf(buf + n, sizeof(buf) - n, " x%u 0x%016" PRIx64, r.rd, r.rd_value);
  if (r.frd_we)
    n += std::snprintf(buf + n, sizeof(buf) - n, " f%u 0x%016" PRIx64, r.rd, r.rd_value);
  if (r.mem_valid && r.mem_we) {
    n += std::snprintf(buf + n, sizeof(buf) - n, " store 0x%016" PRIx64 " %u 0x%016" PRIx64,
                       r.mem_addr, 1u << r.mem_size, r.mem_wdata);
  } else if (r.mem_valid) {
    n += std::snprintf(buf + n, sizeof(buf) - n, " load 0x%016" PRIx64 " %u", r.mem_addr,
                       1u << r.mem_size);
  }
  if (nondet) n += std::snprintf(buf + n, sizeof(buf) - n, " nd");
  return std::string(buf, n);
}

bool wk_insn_is_csr(uint32_t insn, uint32_t &csr) {
  const uint32_t opcode = insn & 0x7F;
  const uint32_t funct3 = (insn >> 12) & 7;
  if (opcode != 0x73 || funct3 == 0 || funct3 == 4) return false;
  csr = insn >> 20;
  return true;
}

bool wk_csr_is_nondeterministic(uint32_t csr) {
  // cycle, time, instret, hpmcounter3..31 and the M-mode counters, mip and sip, and the
  // bus-error status and address (wkbuserr, wkbuserraddr), which record AXI responses.
  if (csr >= 0xC00 && csr <= 0xC1F) return true;
  if (csr >= 0xB00 && csr <= 0xB1F) return true;
  return csr == 0x344 || csr == 0x144 || csr == 0x7C1 || csr == 0x7C2;
}

bool wk_csr_is_custom(uint32_t csr) { return csr >= 0x7C0 && csr <= 0x7FF; }
