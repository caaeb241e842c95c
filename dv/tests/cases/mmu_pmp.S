/* PMP regions of every mode and their faults: NA4 read-only (store, AMO and a partly matching
 * 8-byte load fault), TOR with no permission (bounds checked at both ends), NAPOT execute-only
 * (fetch works, load faults), NAPOT without X (fetch faults), a NAPOT region over a page table
 * that S may not read (the walk raises the access fault of the original load, store and
 * fetch), region priority, and a locked NA4 region that binds M mode and ignores writes. */
#include "wk_test.h"
#include "wk_vm.h"

#define R_NA4 0x80500000
#define R_TOR_HI 0x80510000
#define R_XO 0x80520000
#define R_NOX 0x80530000
#define R_LOCK 0x80540000
#define PG(i) (VM_4K_BASE + (i) * 4096)

#define CAUSE_FETCH_ACC 1
#define CAUSE_LOAD_ACC 5
#define CAUSE_STORE_ACC 7

.macro FAULT cause, va, priv, code, insn:vararg
  li s1, \va
  EXPECT_FAULT \cause, .Lr\@, \priv, s1
  \insn
  li a0, \code
  j wk_fail
.Lr\@:
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  /* c.ret at the start of the execute-only region */
  li t3, R_XO
  li t4, 0x8082
  sh t4, 0(t3)
  fence.i
  /* entries: 0 NA4 R, 1 TOR [R_NA4, R_TOR_HI) none, 2 NAPOT 64 KiB X, 3 NAPOT 4 KiB RW,
     4 NAPOT 4 KiB none over vm_l0 (off for now), 7 NAPOT everything RWX */
  li t0, R_NA4 >> 2
  csrw pmpaddr0, t0
  li t0, R_TOR_HI >> 2
  csrw pmpaddr1, t0
  li t0, (R_XO >> 2) | 0x1FFF
  csrw pmpaddr2, t0
  li t0, (R_NOX >> 2) | 0x1FF
  csrw pmpaddr3, t0
  la t0, vm_l0
  srli t0, t0, 2
  ori t0, t0, 0x1FF
  csrw pmpaddr4, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1F0000001B1C0811
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK_REG t0, t1, 1
  la s0, s_bare
  RUN_AT 1, s0
  /* M mode is not bound by unlocked entries */
  li t3, R_NA4 + 0x1000
  lw t4, 0(t3)
  sw t4, 0(t3)
  /* Sv39 with vm_l0 behind entry 4 (no permission) */
  VM_BASE_MAP vm_root
  VM_SET_PA vm_l0, 0, 0x80600000, PTE_LEAF|PTE_R|PTE_W
  VM_SET_PA vm_l0, 1, 0x80601000, PTE_LEAF|PTE_X
  li t0, 0x18 << 32
  csrs pmpcfg0, t0
  VM_ON vm_root, 1
  la s0, s_walk
  RUN_AT 1, s0
  csrw satp, zero
  li t0, 0x18 << 32
  csrc pmpcfg0, t0
  sfence.vma
  /* locked NA4 read-only region: binds M; its configuration and address ignore writes */
  li t0, R_LOCK >> 2
  csrw pmpaddr5, t0
  li t0, 0x91 << 40
  csrs pmpcfg0, t0
  li t3, R_LOCK
  lw t4, 0(t3)
  FAULT CAUSE_STORE_ACC, R_LOCK, 3, 60, sw t4, 0(s1)
  FAULT CAUSE_STORE_ACC, R_LOCK, 3, 61, amoor.w t4, t4, (s1)
  li t0, 0xFF << 40
  csrc pmpcfg0, t0
  csrr t1, pmpcfg0
  srli t1, t1, 40
  andi t1, t1, 0xFF
  CHECK_EQ t1, 0x91, 62
  csrw pmpaddr5, zero
  csrr t1, pmpaddr5
  CHECK_EQ t1, R_LOCK >> 2, 63
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* S mode, Bare */
s_bare:
  li t3, R_NA4
  lw t4, 0(t3)
  FAULT CAUSE_STORE_ACC, R_NA4, 1, 20, sw t4, 0(s1)
  FAULT CAUSE_STORE_ACC, R_NA4, 1, 21, amoadd.w t4, t4, (s1)
  FAULT CAUSE_LOAD_ACC, R_NA4, 1, 22, ld t4, 0(s1)
  FAULT CAUSE_LOAD_ACC, R_NA4+4, 1, 23, lw t4, 0(s1)
  FAULT CAUSE_LOAD_ACC, R_TOR_HI-4, 1, 24, lw t4, 0(s1)
  li t3, R_TOR_HI
  lw t4, 0(t3)
  li t3, R_XO
  jalr t3
  FAULT CAUSE_LOAD_ACC, R_XO, 1, 25, lh t4, 0(s1)
  FAULT CAUSE_FETCH_ACC, R_NOX, 1, 26, jalr s1
  li t3, R_NOX
  sd t3, 8(t3)
  VM_RET 1

/* S mode, Sv39: the walks for pages 0 and 1 read vm_l0, which S may not read */
s_walk:
  FAULT CAUSE_LOAD_ACC, PG(0)+8, 1, 40, ld t4, 0(s1)
  FAULT CAUSE_STORE_ACC, PG(0)+16, 1, 41, sd t4, 0(s1)
  FAULT CAUSE_FETCH_ACC, PG(1), 1, 42, jalr s1
  VM_RET 1

  VM_TABLES
