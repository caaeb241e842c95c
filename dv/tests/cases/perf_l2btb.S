/* L2-BTB hit cost: a chain of 128 taken jumps, one fetch block each, plus the loop's taken
 * branch (129 blocks per iteration), more blocks than the L1-BTB holds (64 entries
 * edge-application, 16 sensor-gateway) and far fewer than the L2-BTB (2048, 256). The chain
 * visits every block once per iteration, so each L1-BTB set sees more distinct blocks per
 * iteration than it has ways (8 or more per 4-way set): with round-robin replacement every
 * lookup misses the L1-BTB once warm, and hits the L2-BTB, which holds the L1 victims.
 *
 * Layout (see the index and tag functions of the prediction unit): eight 64-byte lines, line k
 * at chain_lines + 576 * k, each holding 16 jumps of 4 bytes (slot i at offset 4 * i). Every jump
 * is a block of its own, so the block start S is the jump's address. Inside a line, the
 * low four index bits S[8:5] ^ S[4:1] differ for all 16 slots; the lines differ in S[13:9],
 * so the 128 blocks have 128 different L2-BTB sets on edge-application, and on
 * sensor-gateway (64 sets, S[10:5] folded) two blocks share a set, with different partial
 * tags (S[11]); the loop branch, below the first line, has a set (edge) or partial tag
 * (sensor) that no slot has. Line k is line 9 * k from the first, so the lines fall in
 * different sets of both I-caches (128 and 32 sets of 64 bytes) and the chain stays resident.
 *
 * Order: slot (k, i) jumps to slot (k + 1, i), slot (7, i) to slot (0, i + 1), slot (7, 15)
 * to the loop branch, which goes back to slot (0, 0). The program times, through the same
 * code (timed, called from one loop), a warm-up run of ITER iterations, a run of ITER and one
 * of 2 * ITER; the difference of the last two is ITER iterations without the fixed costs.
 *
 * The fixed costs cancel only if both runs start from the same front-end state. The front end
 * runs ahead of the serializing counter reads that open a run, so the chain blocks it has
 * predicted (and copied from the L2-BTB into the L1-BTB) when mcycle is read depend on the path
 * it took there and on how long the back end needed to reach the read: a call site seen for
 * the first time is found by a decode-time resteer whose time depends on the back end, and a
 * block of the calling code can alias another block's L2-BTB entry (8-bit partial tags, the
 * block's start offset folded into the set index), which costs a resteer. Runs started from
 * different call sites, each right after the counter reads of the previous run, so differed
 * by a few cycles of head start, which the difference reports as a fraction of a bubble per
 * block. Here every run goes through one call site (timed), and the counter reads wait behind
 * a chain of dependent divides, longer than the front end needs to fill the fetch target
 * queue: at the first counter read of either run the front end has stopped on a full queue,
 * holding the same blocks, with the same prediction state.
 *
 * It prints the cycles per block minus one (the bubbles per L2-BTB hit, x1000) with the
 * requirement's target of at most three bubbles, and, from mhpmcounter3 and mhpmcounter4
 * counting the L1-BTB demand misses and the L2-BTB overrides, the misses and overrides per
 * block (x1000; 1000 when every block misses and hits as intended; printed only), and from
 * mhpmcounter5 the I-cache misses of the ITER iterations (0 when the chain stays resident). */
#include "wk_test.h"

#define ITER 24
#define LINES 8
#define SLOTS 16
#define LINE_STRIDE 576
#define BLOCKS (LINES * SLOTS + 1)
#define EVT_L1BTB_DEMAND_MISS 1
#define EVT_L2BTB_OVERRIDE 3
#define EVT_ICACHE_MISS 5
#define RUNS 3

  .section .rodata
  .align 3
run_iters:
  .dword ITER, ITER, 2 * ITER
name_cyc:
  .string "l2btb_chain_cycles"
name_bub:
  .string "l2btb_hit_bubbles"
name_miss:
  .string "l2btb_l1_misses_per_block"
name_ovr:
  .string "l2btb_overrides_per_block"
name_icm:
  .string "l2btb_icache_misses"
unit_miss:
  .string "misses"
unit_cyc:
  .string "cycles"
unit_x1000:
  .string "x1000"

  .bss
  .align 3
/* Per run: cycles, L1-BTB demand misses, L2-BTB overrides, I-cache misses. */
run_results:
  .space RUNS * 32

  .text
  .globl main
main:
  addi sp, sp, -48
  sd ra, 0(sp)
  sd s1, 8(sp)
  sd s2, 16(sp)
  sd s3, 24(sp)
  sd s4, 32(sp)
  sd s5, 40(sp)
  li t0, EVT_L1BTB_DEMAND_MISS
  csrw mhpmevent3, t0
  li t0, EVT_L2BTB_OVERRIDE
  csrw mhpmevent4, t0
  li t0, EVT_ICACHE_MISS
  csrw mhpmevent5, t0
  /* The warm-up (every block trained into the L1-BTB and evicted into the L2-BTB), then the
     two measured runs, all from this one call site. */
  la s1, run_iters
  la s2, run_results
  li s3, RUNS
1:
  ld a0, 0(s1)
  call timed
  sd a0, 0(s2)
  sd a1, 8(s2)
  sd a2, 16(s2)
  sd a3, 24(s2)
  addi s1, s1, 8
  addi s2, s2, 32
  addi s3, s3, -1
  bnez s3, 1b
  /* Differences of the 2 * ITER run and the ITER run. */
  la t0, run_results
  ld s1, 64(t0)
  ld t1, 32(t0)
  sub s1, s1, t1
  ld s2, 72(t0)
  ld t1, 40(t0)
  sub s2, s2, t1
  ld s3, 80(t0)
  ld t1, 48(t0)
  sub s3, s3, t1
  ld s4, 88(t0)
  ld t1, 56(t0)
  sub s4, s4, t1
  la a0, name_cyc
  mv a1, s1
  la a2, unit_cyc
  li a3, 0
  call wk_report
  /* Bubbles per block: (1000 * cycles - 1000 * blocks) / blocks, rounded to the nearest
     unit. */
  li t0, 1000
  mul a1, s1, t0
  li t0, ITER * BLOCKS * 1000 - (ITER * BLOCKS) / 2
  sub a1, a1, t0
  li t0, ITER * BLOCKS
  divu a1, a1, t0
  la a0, name_bub
  la a2, unit_x1000
  li a3, 3000
  call wk_report_max
  li t0, 1000
  mul a1, s2, t0
  li t0, ITER * BLOCKS
  divu a1, a1, t0
  la a0, name_miss
  la a2, unit_x1000
  li a3, 0
  call wk_report
  li t0, 1000
  mul a1, s3, t0
  li t0, ITER * BLOCKS
  divu a1, a1, t0
  la a0, name_ovr
  la a2, unit_x1000
  li a3, 0
  call wk_report
  la a0, name_icm
  mv a1, s4
  la a2, unit_miss
  li a3, 0
  call wk_report
  ld ra, 0(sp)
  ld s1, 8(sp)
  ld s2, 16(sp)
  ld s3, 24(sp)
  ld s4, 32(sp)
  ld s5, 40(sp)
  addi sp, sp, 48
  li a0, 0
  ret

/* timed(a0 iterations): runs chain(a0) and returns its core cycles in a0 and its L1-BTB
   demand misses, L2-BTB overrides and I-cache misses in a1 to a3. The divides delay the
   counter reads until the fetch target queue is full (see the header). */
timed:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, -1
  li t1, 3
  divu t0, t0, t1
  divu t0, t0, t1
  divu t0, t0, t1
  divu t0, t0, t1
  csrr t3, mhpmcounter3
  csrr t4, mhpmcounter4
  csrr t5, mhpmcounter5
  csrr t2, mcycle
  call chain
  csrr t1, mcycle
  csrr a1, mhpmcounter3
  csrr a2, mhpmcounter4
  csrr a3, mhpmcounter5
  sub a0, t1, t2
  sub a1, a1, t3
  sub a2, a2, t4
  sub a3, a3, t5
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

/* chain(a0): a0 iterations of the 128 jumps and the loop branch. In a section of its own,
   uncompressed and not relaxed: every slot is one 4-byte jump at its fixed address. */
  .section .text.wk_chain, "ax", @progbits
  .option push
  .option norvc
  .option norelax

/* Slot (k, i): a jump to the next slot of the chain order. */
.macro SLOT k, i
  .if \k < LINES - 1
  j chain_lines + LINE_STRIDE * (\k + 1) + 4 * \i
  .elseif \i < SLOTS - 1
  j chain_lines + 4 * (\i + 1)
  .else
  j chain_loop
  .endif
.endm

/* Line k: its 16 slots, then the gap to the next line. */
.macro LINE k
  .irp i, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  SLOT \k, \i
  .endr
  .if \k < LINES - 1
  .skip LINE_STRIDE - 4 * SLOTS
  .endif
.endm

/* The loop branch, a block of its own 128 bytes below the first line, in a 512-byte window
   (S[13:9], edge) and of a partial tag (sensor) that no slot has, so it has its own L2-BTB
   entry; the taken branch back to the first line is in range. */
  .balign 4096
  .skip 4096 - 128
chain_loop:
  addi a0, a0, -1
  bnez a0, chain_lines
  ret

chain:
  j chain_lines

  .balign 4096
chain_lines:
  LINE 0
  LINE 1
  LINE 2
  LINE 3
  LINE 4
  LINE 5
  LINE 6
  LINE 7
  .option pop
