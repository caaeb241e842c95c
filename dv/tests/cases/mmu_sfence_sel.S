/* Selective sfence.vma, seen through the TLB miss counters: mhpmcounter3 counts DTLB misses
 * (EVT_DTLB_MISS), mhpmcounter4 ITLB misses (EVT_ITLB_MISS). Two address spaces (ASID 1 and
 * 2) map the same pages: the identity GiB (non-global; the S-mode code and its stores), two
 * non-global 4 KiB data pages P0 and P1 and a global 4 KiB page PG. A round runs a short
 * S-mode routine (one ITLB and one DTLB entry of the identity GiB) and loads P0, P1 and PG
 * from M with MPRV and MPP = S; the program counts the misses of each round. Every entry a
 * round needs fits in the smallest TLB (8 entries), so a round that follows a round misses
 * exactly on the entries the fence between them selects, as the privileged specification
 * defines them: rs1 = VA, rs2 = x0 the entries of that page in every address space, global
 * ones too; rs1 = x0, rs2 = ASID the non-global entries of that ASID; rs1 = VA, rs2 = ASID
 * the non-global entries of that page and ASID; rs1 = rs2 = x0 every entry. A satp write
 * flushes nothing. The counter values are handed to the reference model, so the program
 * checks the counts itself; the loaded values are checked too. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_P0 0x80600000
#define PA_P1 0x80601000
#define PA_PG 0x80602000
#define VA_P0 VM_4K_BASE
#define VA_P1 (VM_4K_BASE + 4096)
#define VA_PG (VM_4K_BASE + 2 * 4096)
#define EVT_ITLB_MISS 8
#define EVT_DTLB_MISS 9

/* t4 = the doubleword at va, loaded from M with MPRV and MPP = S. Uses t0. The mstatus writes
 * refetch, so the load is never speculative. */
.macro LD_VA va
  li t0, 0x1800
  csrc mstatus, t0
  li t0, (1 << 11) | ST_MPRV
  csrs mstatus, t0
  li t4, \va
  ld t4, 0(t4)
  li t0, ST_MPRV
  csrc mstatus, t0
.endm

.macro SATP root, asid
  la t0, \root
  srli t0, t0, 12
  li t1, SATP_SV39 | ((\asid) << 44)
  or t0, t0, t1
  csrw satp, t0
.endm

/* One round: the S routine, then the three loads; then the DTLB and ITLB misses of the round
 * must be dmiss and imiss. The counters are read after a serializing CSR write (the last
 * load's MPRV clear), so every miss of the round has been counted. */
.macro ROUND dmiss, imiss, code
  csrr s2, mhpmcounter3
  csrr s3, mhpmcounter4
  la s0, s_code
  RUN_AT 1, s0
  LD_VA VA_P0
  CHECK_EQ t4, 0xA0, (\code + 1)
  LD_VA VA_P1
  CHECK_EQ t4, 0xA1, (\code + 2)
  LD_VA VA_PG
  CHECK_EQ t4, 0xA2, (\code + 3)
  csrr t4, mhpmcounter3
  sub t4, t4, s2
  CHECK_EQ t4, \dmiss, (\code + 4)
  csrr t4, mhpmcounter4
  sub t4, t4, s3
  CHECK_EQ t4, \imiss, (\code + 5)
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, EVT_DTLB_MISS
  csrw mhpmevent3, t0
  li t0, EVT_ITLB_MISS
  csrw mhpmevent4, t0
  li t3, PA_P0
  li t4, 0xA0
  sd t4, 0(t3)
  li t3, PA_P1
  li t4, 0xA1
  sd t4, 0(t3)
  li t3, PA_PG
  li t4, 0xA2
  sd t4, 0(t3)
  /* Both roots share vm_l1 and vm_l0; PG is global. */
  VM_BASE_MAP vm_root2
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l0, 0, PA_P0, PTE_LEAF | PTE_R | PTE_W
  VM_SET_PA vm_l0, 1, PA_P1, PTE_LEAF | PTE_R | PTE_W
  VM_SET_PA vm_l0, 2, PA_PG, PTE_LEAF | PTE_R | PTE_W | PTE_G
  VM_ON vm_root, 1
  /* ASID 1 cold: the identity GiB (DTLB and ITLB), P0, P1, PG; then everything hits. */
  ROUND 4, 1, 0x10
  ROUND 0, 0, 0x20
  /* ASID 2 (no fence): its own identity GiB, P0 and P1; PG is global and hits. */
  SATP vm_root2, 2
  ROUND 3, 1, 0x30
  SATP vm_root, 1
  ROUND 0, 0, 0x40
  /* rs1 = P0, rs2 = x0: P0 of both address spaces. */
  li a1, VA_P0
  sfence.vma a1, zero
  ROUND 1, 0, 0x50
  SATP vm_root2, 2
  ROUND 1, 0, 0x60
  SATP vm_root, 1
  /* rs1 = x0, rs2 = 2 from ASID 1: ASID 1 keeps its entries; ASID 2 keeps PG only. */
  li a2, 2
  sfence.vma zero, a2
  ROUND 0, 0, 0x70
  SATP vm_root2, 2
  ROUND 3, 1, 0x80
  SATP vm_root, 1
  ROUND 0, 0, 0x90
  /* rs1 = PG, rs2 = 1: a global entry is kept by an ASID fence. */
  li a1, VA_PG
  li a2, 1
  sfence.vma a1, a2
  ROUND 0, 0, 0xA0
  /* rs1 = P1, rs2 = 1: P1 of ASID 1 only. */
  li a1, VA_P1
  li a2, 1
  sfence.vma a1, a2
  ROUND 1, 0, 0xB0
  SATP vm_root2, 2
  ROUND 0, 0, 0xC0
  SATP vm_root, 1
  /* rs1 = PG, rs2 = x0: the global entry goes. */
  li a1, VA_PG
  sfence.vma a1, zero
  ROUND 1, 0, 0xD0
  /* rs1 = the code's VA, rs2 = 1: the identity GiB of ASID 1 in both TLBs. */
  la a1, s_code
  li a2, 1
  sfence.vma a1, a2
  ROUND 1, 1, 0xE0
  SATP vm_root2, 2
  ROUND 0, 0, 0xF0
  SATP vm_root, 1
  /* rs1 = x0, rs2 = 1: the non-global entries of ASID 1; PG stays. */
  li a2, 1
  sfence.vma zero, a2
  ROUND 3, 1, 0x100
  /* rs1 = rs2 = x0: everything, in both address spaces. */
  sfence.vma zero, zero
  ROUND 4, 1, 0x110
  SATP vm_root2, 2
  ROUND 3, 1, 0x120
  li t0, ST_MPRV | 0x1800
  csrc mstatus, t0
  csrw satp, zero
  csrw mhpmevent3, zero
  csrw mhpmevent4, zero
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* The S-mode routine: straight-line code in the identity GiB; the stores and the load of
 * VM_RET go through that GiB's DTLB entry. Nothing after the ecall is a load or a store. */
  .balign 64
s_code:
  nop
  VM_RET 1
1:
  j 1b

  VM_TABLES
