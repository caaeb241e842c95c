// Reference model of the RV64I integer and control-transfer operations, for the alu_bru unit
// test. Written from "The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA", chapter
// "RV64I Base Integer Instruction Set": register-immediate and register-register operations,
// the W forms (32-bit operation, result sign-extended; shifts by the low five bits), LUI and
// AUIPC, JAL and JALR (target rs1 + imm with bit 0 cleared, link pc + 4, pc + 2 for the
// compressed forms), and the conditional branches (target pc + imm).
#include <cstdint>

#include "svdpi.h"

// Operation numbers: the values of the micro-op format's operation enumeration.
enum {
  REF_ADD = 1,
  REF_SUB = 2,
  REF_SLL = 3,
  REF_SLT = 4,
  REF_SLTU = 5,
  REF_XOR = 6,
  REF_SRL = 7,
  REF_SRA = 8,
  REF_OR = 9,
  REF_AND = 10,
  REF_LUI = 11,
  REF_BEQ = 16,
  REF_BNE = 17,
  REF_BLT = 18,
  REF_BGE = 19,
  REF_BLTU = 20,
  REF_BGEU = 21,
  REF_JAL = 22,
  REF_JALR = 23,
  REF_AUIPC = 24
};

extern "C" uint64_t wk_ref_alu(uint32_t op, svBit word, uint64_t rs1, uint64_t rs2, uint32_t imm,
                               svBit rs2_used);
extern "C" void wk_ref_bru(uint32_t op, svBit is_rvc, uint64_t pc, uint64_t rs1, uint64_t rs2,
                           uint32_t imm, svBit* taken, uint64_t* target, uint64_t* result);

static uint64_t sext32(uint64_t x) { return (uint64_t)(int64_t)(int32_t)(uint32_t)x; }

// Register-immediate and register-register operations; imm is the sign-extended 32-bit field.
uint64_t wk_ref_alu(uint32_t op, svBit word, uint64_t rs1, uint64_t rs2, uint32_t imm,
                    svBit rs2_used) {
  uint64_t simm = (uint64_t)(int64_t)(int32_t)imm;
  uint64_t b = rs2_used ? rs2 : simm;
  if (word) {
    uint32_t a32 = (uint32_t)rs1;
    uint32_t sh = (uint32_t)b & 31;
    switch (op) {
      case REF_ADD: return sext32(a32 + (uint32_t)b);
      case REF_SUB: return sext32(a32 - (uint32_t)b);
      case REF_SLL: return sext32(a32 << sh);
      case REF_SRL: return sext32(a32 >> sh);
      case REF_SRA: return sext32((uint32_t)((int32_t)a32 >> sh));
      default: return 0;
    }
  }
  uint32_t sh = (uint32_t)b & 63;
  switch (op) {
    case REF_ADD: return rs1 + b;
    case REF_SUB: return rs1 - b;
    case REF_SLL: return rs1 << sh;
    case REF_SLT: return (int64_t)rs1 < (int64_t)b ? 1 : 0;
    case REF_SLTU: return rs1 < b ? 1 : 0;
    case REF_XOR: return rs1 ^ b;
    case REF_SRL: return rs1 >> sh;
    case REF_SRA: return (uint64_t)((int64_t)rs1 >> sh);
    case REF_OR: return rs1 | b;
    case REF_AND: return rs1 & b;
    case REF_LUI: return simm;
    default: return 0;
  }
}

// Branches, jumps and AUIPC at pc: direction, the correct next pc (target when taken, else the
// fall-through) and the value written to rd (link or pc + imm; zero for branches).
void wk_ref_bru(uint32_t op, svBit is_rvc, uint64_t pc, uint64_t rs1, uint64_t rs2, uint32_t imm,
                svBit* taken, uint64_t* target, uint64_t* result) {
  uint64_t simm = (uint64_t)(int64_t)(int32_t)imm;
  uint64_t link = pc + (is_rvc ? 2 : 4);
  bool t = false;
  uint64_t dest = pc + simm;
  switch (op) {
    case REF_BEQ: t = rs1 == rs2; break;
    case REF_BNE: t = rs1 != rs2; break;
    case REF_BLT: t = (int64_t)rs1 < (int64_t)rs2; break;
    case REF_BGE: t = (int64_t)rs1 >= (int64_t)rs2; break;
    case REF_BLTU: t = rs1 < rs2; break;
    case REF_BGEU: t = rs1 >= rs2; break;
    case REF_JAL: t = true; break;
    case REF_JALR:
      t = true;
      dest = (rs1 + simm) & ~(uint64_t)1;
      break;
    default: break;
  }
  *taken = t ? 1 : 0;
  *target = t ? dest : link;
  if (op == REF_AUIPC) *result = pc + simm;
  else if (op == REF_JAL || op == REF_JALR) *result = link;
  else *result = 0;
}
