/* TLB miss events under Sv39 (MMU, "Misses"; Registers, "Performance events"): mhpmcounter3
 * counts event 9 (DTLB miss), mhpmcounter4 event 8 (ITLB miss).
 * - M-mode loads with MPRV and MPP = S from N_DATA virtual pages that no access has used since
 *   the sfence.vma: each page needs its own walk, whose DTLB miss is counted, so the DTLB
 *   count rises by at least N_DATA; M-mode fetches are not translated, so the ITLB count stays.
 * - S-mode code calls through N_CODE virtual aliases of one code page, none used before: the
 *   ITLB count rises by at least N_CODE.
 * - With menvcfg.ADUE = 1, M-mode loads (MPRV, MPP = S) from N_AD pages whose PTEs have D
 *   clear bring them into the DTLB (N_AD is below the DTLB size), then stores to two of them
 *   hit entries that need D: each walk's answer replaces the entry that hit (MMU, "Misses"),
 *   so loads from all N_AD pages afterwards miss the DTLB no more (count unchanged).
 * The loaded values are checked as well. Counts are not modelled by Spike: core only. */
#include "wk_test.h"
#include "wk_vm.h"

#define EVT_ITLB_MISS 8
#define EVT_DTLB_MISS 9
#define PA_DATA 0x80600000
#define N_DATA 12
#define N_CODE 10
#define CODE_IDX 64
#define N_AD 6
#define AD_IDX 32
#define FAIL_DATA 0x50
#define FAIL_DTLB_COUNT 0x51
#define FAIL_ITLB_IN_M 0x52
#define FAIL_ITLB_COUNT 0x53
#define FAIL_CALLS 0x54
#define FAIL_AD_DATA 0x55
#define FAIL_AD_EVICT 0x56

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  VM_BASE_MAP vm_root
  /* data page i: VA VM_4K_BASE + i * 4 KiB, physical page PA_DATA + i * 4 KiB holding i + 1 */
  .set i, 0
  .rept N_DATA
  li t3, PA_DATA+i*4096
  li t4, i+1
  sd t4, 0(t3)
  VM_SET_PA vm_l0, i, (PA_DATA+i*4096), PTE_LEAF|PTE_R
  .set i, i+1
  .endr
  /* A/D page i: physical page PA_DATA + (N_DATA + i) * 4 KiB holding 100 + i, W and D clear */
  .set i, 0
  .rept N_AD
  li t3, PA_DATA+(N_DATA+i)*4096
  li t4, 100+i
  sd t4, 0(t3)
  VM_SET_PA vm_l0, (AD_IDX+i), (PA_DATA+(N_DATA+i)*4096), PTE_V|PTE_A|PTE_R|PTE_W
  .set i, i+1
  .endr
  la t3, code_page
  .set i, 0
  .rept N_CODE
  VM_SET vm_l0, (CODE_IDX+i), t3, PTE_LEAF|PTE_X
  .set i, i+1
  .endr
  li t0, EVT_DTLB_MISS
  csrw mhpmevent3, t0
  li t0, EVT_ITLB_MISS
  csrw mhpmevent4, t0
  csrw mcountinhibit, zero
  VM_ON vm_root, 5

  /* Loads through the S translation from M mode. */
  li t0, 0x1800
  csrc mstatus, t0
  li t0, (1 << 11) | ST_MPRV
  csrs mstatus, t0
  csrr s0, mhpmcounter3
  csrr s1, mhpmcounter4
  li s2, VM_4K_BASE
  li s3, 0
  li s4, N_DATA
1:
  ld t4, 0(s2)
  add s3, s3, t4
  li t4, 4096
  add s2, s2, t4
  addi s4, s4, -1
  bnez s4, 1b
  csrr s5, mhpmcounter3
  csrr s6, mhpmcounter4
  li t0, ST_MPRV
  csrc mstatus, t0
  li t0, N_DATA*(N_DATA+1)/2
  CHECK_REG s3, t0, FAIL_DATA
  sub t0, s5, s0
  li t1, N_DATA
  bgeu t0, t1, 2f
  li a0, FAIL_DTLB_COUNT
  j wk_fail
2:
  CHECK_REG s6, s1, FAIL_ITLB_IN_M

  /* Calls through the code aliases from S mode. */
  csrr s0, mhpmcounter4
  la s1, s_code
  RUN_AT 1, s1
  csrr s1, mhpmcounter4
  li t0, N_CODE
  CHECK_REG a3, t0, FAIL_CALLS
  sub t0, s1, s0
  li t1, N_CODE
  bgeu t0, t1, 3f
  li a0, FAIL_ITLB_COUNT
  j wk_fail
3:

  /* Hardware D update: the walk's answer replaces the entry that hit. */
  li t0, 1 << 61
  csrs menvcfg, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, (1 << 11) | ST_MPRV
  csrs mstatus, t0
  li s2, VM_4K_BASE + AD_IDX*4096
  li s4, N_AD
4:
  ld t4, 0(s2)
  li t4, 4096
  add s2, s2, t4
  addi s4, s4, -1
  bnez s4, 4b
  li s2, VM_4K_BASE + (AD_IDX+2)*4096
  sd s4, 8(s2)
  li s2, VM_4K_BASE + (AD_IDX+4)*4096
  sd s4, 8(s2)
  csrr s0, mhpmcounter3
  li s2, VM_4K_BASE + AD_IDX*4096
  li s3, 0
  li s4, N_AD
5:
  ld t4, 0(s2)
  add s3, s3, t4
  li t4, 4096
  add s2, s2, t4
  addi s4, s4, -1
  bnez s4, 5b
  csrr s1, mhpmcounter3
  li t0, ST_MPRV
  csrc mstatus, t0
  li t0, 1 << 61
  csrc menvcfg, t0
  li t0, N_AD*100+N_AD*(N_AD-1)/2
  CHECK_REG s3, t0, FAIL_AD_DATA
  CHECK_REG s1, s0, FAIL_AD_EVICT

  csrw satp, zero
  sfence.vma
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_code:
  li a3, 0
  li s2, VM_4K_BASE + CODE_IDX*4096
  li s3, N_CODE
1:
  jalr s2
  li t4, 4096
  add s2, s2, t4
  addi s3, s3, -1
  bnez s3, 1b
  VM_RET 1

  .balign 4096
code_page:
  addi a3, a3, 1
  ret

  VM_TABLES
