/* Streaming read bandwidth: one 8-byte load per 64-byte line over memory that no run reads
 * twice, eight independent loads per loop iteration (no load's address or use depends on
 * another load), so every load is a D-cache miss and the misses can fill every MSHR. The
 * memory lies above the program image and the stack (from _end, rounded up to 4 KiB): the
 * program never writes it and it reads zero, so the lines it evicts are clean.
 *
 * After a warm-up run of LINES lines the program times a run of LINES and one of 2 * LINES
 * lines with mcycle, each over new lines; their difference is LINES lines without the fixed
 * costs. It prints the read bandwidth used, as bytes per core cycle over the 8 bytes per core
 * cycle of the 128-bit AXI port at half the core clock (x1000), with the requirement's target
 * of 80 %. mhpmcounter3 counts the D-cache misses of the timed runs (misses per line, x1000;
 * 1000 when every load misses as intended).
 *
 * Misses in flight: a dependent chase over new lines (each load's address is computed from
 * the previous load's data) gives the latency of one miss to its use, W cycles. By Little's
 * law the misses in flight of the stream are about W over the cycles per line of the stream
 * (x1000); the latency under load is at least W, so this estimates the occupancy from below.
 * The AXI clock of the run must be half the core clock for the bandwidth figure to hold. */
#include "wk_test.h"

#define LINES 512
#define CHASE 64
#define LINE_BYTES 64
#define GROUP 8
#define EVT_DCACHE_MISS 6

  .section .rodata
name_cyc:
  .string "stream_cycles"
name_bpc:
  .string "stream_bytes_per_cycle"
name_use:
  .string "stream_axi_read_use"
name_miss:
  .string "stream_dcache_misses_per_line"
name_lat:
  .string "stream_miss_latency"
name_mif:
  .string "stream_misses_in_flight"
unit_cyc:
  .string "cycles"
unit_x1000:
  .string "x1000"

  .text
  .globl main
main:
  addi sp, sp, -64
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  sd s2, 24(sp)
  sd s3, 32(sp)
  sd s4, 40(sp)
  sd s5, 48(sp)
  li t0, EVT_DCACHE_MISS
  csrw mhpmevent3, t0
  /* s4: the next unread line, from _end rounded up to 4 KiB. */
  la s4, _end
  li t0, 4095
  add s4, s4, t0
  srli s4, s4, 12
  slli s4, s4, 12
  /* Warm-up run. */
  mv a0, s4
  li a1, LINES / GROUP
  call stream
  mv s4, a0
  /* Run of LINES lines: cycles in s1, misses in s2. */
  csrr s2, mhpmcounter3
  mv a0, s4
  li a1, LINES / GROUP
  csrr s0, mcycle
  call stream
  csrr s1, mcycle
  csrr t1, mhpmcounter3
  mv s4, a0
  sub s1, s1, s0
  sub s2, t1, s2
  /* Run of 2 * LINES lines; the differences are LINES lines. */
  csrr s3, mhpmcounter3
  mv a0, s4
  li a1, 2 * LINES / GROUP
  csrr s0, mcycle
  call stream
  csrr t0, mcycle
  csrr t1, mhpmcounter3
  mv s4, a0
  sub t0, t0, s0
  sub s1, t0, s1
  sub t1, t1, s3
  sub s2, t1, s2
  /* Dependent chase: a warm-up run of CHASE lines, then runs of CHASE and 2 * CHASE lines;
     the difference of their cycles (s5) is CHASE dependent misses. */
  mv a0, s4
  li a1, CHASE
  call chase
  li a1, CHASE
  csrr s0, mcycle
  call chase
  csrr s5, mcycle
  sub s5, s5, s0
  li a1, 2 * CHASE
  csrr s0, mcycle
  call chase
  csrr t0, mcycle
  sub t0, t0, s0
  sub s5, t0, s5
  la a0, name_cyc
  mv a1, s1
  la a2, unit_cyc
  li a3, 0
  call wk_report
  /* Bytes per cycle (x1000): 1000 * 64 * LINES / cycles, rounded. */
  li t0, 1000 * LINE_BYTES * LINES
  srli a1, s1, 1
  add a1, a1, t0
  divu a1, a1, s1
  la a0, name_bpc
  la a2, unit_x1000
  li a3, 6400
  call wk_report
  /* Use of the 8 bytes per cycle (x1000): 1000 * 8 * LINES / cycles, rounded. */
  li t0, 1000 * (LINE_BYTES / 8) * LINES
  srli a1, s1, 1
  add a1, a1, t0
  divu a1, a1, s1
  la a0, name_use
  la a2, unit_x1000
  li a3, 800
  call wk_report
  li t0, 1000
  mul a1, s2, t0
  li t0, LINES
  divu a1, a1, t0
  la a0, name_miss
  la a2, unit_x1000
  li a3, 1000
  call wk_report
  /* Latency of one dependent miss (x1000). */
  li t0, 1000
  mul a1, s5, t0
  li t0, CHASE
  divu a1, a1, t0
  la a0, name_lat
  la a2, unit_x1000
  li a3, 0
  call wk_report
  /* Misses in flight (x1000): W / (cycles / LINES) = 1000 * s5 * LINES / (CHASE * s1). */
  li t0, 1000 * LINES
  mul a1, s5, t0
  li t0, CHASE
  mul t0, t0, s1
  divu a1, a1, t0
  la a0, name_mif
  la a2, unit_x1000
  li a3, 4000
  call wk_report
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  ld s2, 24(sp)
  ld s3, 32(sp)
  ld s4, 40(sp)
  ld s5, 48(sp)
  addi sp, sp, 64
  li a0, 0
  ret

/* stream(a0 = first line, a1 = groups of 8 lines): returns the line after the last in a0. The
   eight loads write eight registers that nothing reads. */
stream:
  ld t0, 0 * LINE_BYTES(a0)
  ld t1, 1 * LINE_BYTES(a0)
  ld t2, 2 * LINE_BYTES(a0)
  ld t3, 3 * LINE_BYTES(a0)
  ld t4, 4 * LINE_BYTES(a0)
  ld t5, 5 * LINE_BYTES(a0)
  ld a6, 6 * LINE_BYTES(a0)
  ld a7, 7 * LINE_BYTES(a0)
  addi a0, a0, GROUP * LINE_BYTES
  addi a1, a1, -1
  bnez a1, stream
  ret

/* chase(a0 = first line, a1 = lines): each load's address is the previous load's data (zero)
   plus the next line; returns the line after the last in a0. */
chase:
  ld t0, 0(a0)
  addi a0, a0, LINE_BYTES
  add a0, a0, t0
  addi a1, a1, -1
  bnez a1, chase
  ret
