/* Exact D bits under interrupts (Svadu, menvcfg.ADUE = 1). Eight 4 KiB pages have leaves with
 * A set and D clear. An S-mode loop loads from them and stores to seven of them (sd, sw, sb and
 * amoadd.d, pages and offsets pseudo-random) while the machine timer line of the testbench
 * device is raised again and again after pseudo-random delays (16 to 271 core cycles), so that
 * interrupts land in front of stores waiting for their D update, of their replays and of the
 * ops around them. The loop keeps in s5 the pages whose store has retired since the last
 * interrupt, and in s6 the page of the store about to run. The M-mode handler reads the eight
 * leaves and requires their D bits to be exactly s5, plus s6 when the interrupt came right
 * after a store (mepc at the instruction that follows it): D set for a store that has not
 * retired, or missing for one that has, fails. It then clears every D bit, executes
 * sfence.vma and lets the loop go on. The leaf values it reads are also compared with the
 * reference model (Spike with Svadu), which sets D exactly when a store executes. Page 7 is
 * loaded, never stored: its D bit must stay clear. */
#include "wk_test.h"
#include "wk_vm.h"

#define PA_PG 0x80600000
#define N_PAGES 8
#define N_IRQ 40
#define MAX_ITER 100000
#define PTE_CLEAN (PTE_V | PTE_R | PTE_W | PTE_A)
#define VA_PG7 (VM_4K_BASE + 7 * 4096)

  .data
  .align 4
save:
  .zero 8 * 6
irq_count:
  .dword 0
lcg:
  .dword 777
d_seen:
  .dword 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, dirt_trap
  csrw mtvec, t0
  VM_BASE_MAP vm_root
  call clean_leaves
  li t0, 1
  slli t0, t0, 61
  csrs menvcfg, t0
  VM_ON vm_root, 1
  li s5, 0
  li s6, 0
  li t0, 1 << IRQ_MTI
  csrw mie, t0
  li t0, 50
  TBDEV_WRITE WK_TBDEV_IRQ_DELAY, t0
  li t0, WK_IRQ_M_TIMER
  TBDEV_WRITE WK_TBDEV_IRQ_SET, t0
  la s0, s_loop
  RUN_AT 1, s0
  csrw mie, zero
  /* The stores after the last interrupt: D is set for exactly their pages. */
  call d_bits
  CHECK_REG t2, s5, 4
  /* Some interrupt found dirty pages (the test reached its case). */
  la t0, d_seen
  ld t0, 0(t0)
  bnez t0, 1f
  li a0, 5
  j wk_fail
1:
  li t0, 1
  slli t0, t0, 61
  csrc menvcfg, t0
  csrw satp, zero
  sfence.vma
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

/* Every leaf of vm_l0[0..7] = page i with A set and D clear. Uses t1 to t4, a1. */
clean_leaves:
  la t1, vm_l0
  li t3, PA_PG
  li t4, N_PAGES
1:
  srli a1, t3, 2
  ori a1, a1, PTE_CLEAN
  sd a1, 0(t1)
  addi t1, t1, 8
  li t2, 4096
  add t3, t3, t2
  addi t4, t4, -1
  bnez t4, 1b
  ret

/* t2 = the D bits of vm_l0[0..7] as a page mask. Uses t1, t3, t4. */
d_bits:
  la t1, vm_l0
  li t2, 0
  li t3, 0
1:
  ld t4, 0(t1)
  andi t4, t4, PTE_D
  beqz t4, 2f
  li t4, 1
  sll t4, t4, t3
  or t2, t2, t4
2:
  addi t1, t1, 8
  addi t3, t3, 1
  li t4, N_PAGES
  blt t3, t4, 1b
  ret

/* The S-mode loop: until the handler has counted N_IRQ interrupts. Uses s1, s7, s8, a0 and
 * t0 to t4; s5 and s6 as described above. */
  .balign 64
s_loop:
  li s1, 0
  li s7, 4242
  li s8, VM_4K_BASE
  li a0, 0
1:
  li t0, 1103515245
  mul s7, s7, t0
  addi s7, s7, 1234
  srli t1, s7, 16
  andi t1, t1, 7
  li t0, 7
  bne t1, t0, 2f
  andi t1, s1, 3
2:
  slli t2, t1, 12
  add t2, t2, s8
  srli t3, s7, 24
  andi t3, t3, 0x1F8
  add t2, t2, t3
  li t0, 1
  sll t0, t0, t1
  li t3, VA_PG7
  ld t4, 0(t3)
  add a0, a0, t4
  ld t4, 0(t2)
  add a0, a0, t4
  srli t3, s7, 8
  andi t3, t3, 3
  mv s6, t0
  beqz t3, st_d
  li t4, 1
  beq t3, t4, st_w
  li t4, 2
  beq t3, t4, st_b
  amoadd.d t4, a0, (t2)
after_amo:
  or s5, s5, s6
  add a0, a0, t4
  j 3f
st_d:
  sd a0, 0(t2)
after_sd:
  or s5, s5, s6
  j 3f
st_w:
  sw a0, 4(t2)
after_sw:
  or s5, s5, s6
  j 3f
st_b:
  sb a0, 3(t2)
after_sb:
  or s5, s5, s6
3:
  xor a0, a0, s7
  mul t4, a0, s1
  add a0, a0, t4
  addi s1, s1, 1
  la t0, irq_count
  ld t0, 0(t0)
  li t1, N_IRQ
  bge t0, t1, 4f
  li t0, MAX_ITER
  blt s1, t0, 1b
  li a0, 3
  j wk_fail
4:
  VM_RET 1

/* Trap handler: machine timer interrupts here, every other trap to the common handler. */
  .balign 4
dirt_trap:
  csrw mscratch, t0
  csrr t0, mcause
  bltz t0, 1f
  csrr t0, mscratch
  j wk_mtrap_entry
1:
  la t0, save
  sd t1, 0(t0)
  sd t2, 8(t0)
  sd t3, 16(t0)
  sd t4, 24(t0)
  sd a1, 32(t0)
  sd ra, 40(t0)
  csrr t1, mcause
  li t2, IRQ_CAUSE(IRQ_MTI)
  beq t1, t2, 2f
  li a0, 6
  j wk_fail
2:
  call d_bits
  la t1, d_seen
  ld t3, 0(t1)
  or t3, t3, t2
  sd t3, 0(t1)
  /* Expected: s5, and s6 when the interrupted instruction follows a store. */
  mv t3, s5
  csrr t1, mepc
  la t4, after_sd
  beq t1, t4, 3f
  la t4, after_sw
  beq t1, t4, 3f
  la t4, after_sb
  beq t1, t4, 3f
  la t4, after_amo
  beq t1, t4, 3f
  j 4f
3:
  or t3, t3, s6
  /* That store's bit is accounted for; the instruction after it must not add it again. */
  li s6, 0
4:
  beq t2, t3, 5f
  li a0, 7
  j wk_fail
5:
  call clean_leaves
  sfence.vma
  li s5, 0
  /* Lower the line and wait until it reads low. */
  li t2, WK_TBDEV_BASE
  sd zero, WK_TBDEV_IRQ_DELAY(t2)
  li t3, WK_IRQ_M_TIMER
  sd t3, WK_TBDEV_IRQ_CLR(t2)
6:
  ld t3, WK_TBDEV_IRQ_LEVEL(t2)
  andi t3, t3, WK_IRQ_M_TIMER
  bnez t3, 6b
  la t1, irq_count
  ld t3, 0(t1)
  addi t3, t3, 1
  sd t3, 0(t1)
  li t1, N_IRQ
  bge t3, t1, 7f
  /* Next delay: 16 + (lcg >> 16) % 256. */
  la t1, lcg
  ld t3, 0(t1)
  li t2, 1103515245
  mul t3, t3, t2
  addi t3, t3, 1234
  sd t3, 0(t1)
  srli t3, t3, 16
  andi t3, t3, 0xFF
  addi t3, t3, 16
  li t2, WK_TBDEV_BASE
  sd t3, WK_TBDEV_IRQ_DELAY(t2)
  li t3, WK_IRQ_M_TIMER
  sd t3, WK_TBDEV_IRQ_SET(t2)
7:
  la t0, save
  ld t1, 0(t0)
  ld t2, 8(t0)
  ld t3, 16(t0)
  ld t4, 24(t0)
  ld a1, 32(t0)
  ld ra, 40(t0)
  csrr t0, mscratch
  mret

  VM_TABLES
