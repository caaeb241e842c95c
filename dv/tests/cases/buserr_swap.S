/* Read-and-clear of wkbuserr against an error recorded between the read and the write of the
 * clearing op (doc/registers.rst, wkbuserr; RISC-V Zicsr: CSRRW swaps atomically). Each
 * round dirties one line X of a page whose writes answer SLVERR or DECERR (the memory agent's
 * +axi_wr_slverr and +axi_wr_decerr: its fill is a normal read) and evicts it with loads of
 * five lines of the same cache set, then repeats
 *     csrrw t3, wkbuserr, t0      (t0 = 3: every read clears PENDING and OVERFLOW)
 *     sd    t3, SCRATCH(device)
 * The memory agent (+axi_errb_lag=1:24) sends the erroring write response of round k exactly
 * 1 + k mod 24 AXI cycles after the response of the first device store issued after the
 * write-back, so over 24 rounds the error arrives at every AXI cycle of a loop iteration of
 * up to 24 AXI cycles; rounds 48 to 95 repeat the sweep with one more dependent instruction
 * per iteration, which moves the csrrw by a core cycle against the device response. The
 * program requires every error to be read exactly once with PENDING set: OVERFLOW clear,
 * DRAIN clear, RESP the page's response, ID a write-back ID (0 or 1, doc/biu.rst) and
 * wkbuserraddr X's line; no read of the round may show a second one. Fail codes: 0x100 + k
 * the error of round k was never read, 0x200 + k it was read twice, 0x300 + k a wrong field,
 * 0x400 + k a wrong address. The reads of wkbuserr are the core's own values (the reference
 * model is handed them), so the program runs on the core only. */
#include "wk_test.h"

#define CSR_WKCTRL 0x7C0
#define CSR_WKBUSERR 0x7C1
#define CSR_WKBUSERRADDR 0x7C2
#define WKCTRL_STREAM_PREFETCH 0x2
#define WR_SLVERR_PAGE 0x80800000
#define WR_DECERR_PAGE 0x80801000
#define WAY_STRIDE 8192
#define LAGS 24
#define ROUNDS (4 * LAGS)
#define MIN_ITER 16
#define MAX_ITER 400
/* PENDING, OVERFLOW, RESP, ID bits [7:5] (zero for IDs 0 and 1), DRAIN */
#define FIELD_MASK 0x1EF

/* One round's loop: s3 counts the reads with PENDING; extra adds one dependent ALU op. */
.macro SWAP_LOOP extra
  li t5, 0
1:
  csrrw t3, CSR_WKBUSERR, t0
  sd t3, WK_TBDEV_SCRATCH(a7)
  andi t4, t3, 1
  bnez t4, 3f
2:
  .if \extra
  addi t4, t4, 1
  .endif
  addi t5, t5, 1
  blt t5, s7, 1b
  bnez s3, 4f
  blt t5, s8, 1b
  j 4f
3:
  /* A record: its fields and its address (nothing else can change them in this round). */
  addi s3, s3, 1
  andi t4, t3, FIELD_MASK
  bne t4, s2, 5f
  csrr t4, CSR_WKBUSERRADDR
  bne t4, s1, 6f
  j 2b
4:
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li t0, WKCTRL_STREAM_PREFETCH
  csrc CSR_WKCTRL, t0
  li a7, WK_TBDEV_BASE
  li s7, MIN_ITER
  li s8, MAX_ITER
  li s0, 0
round:
  /* Group g = k / LAGS: page g & 1 (SLVERR, DECERR), one more instruction when g >= 2. */
  li t1, LAGS
  divu s4, s0, t1
  remu t2, s0, t1
  slli t2, t2, 6
  li s1, WR_SLVERR_PAGE
  li s2, 0x9
  andi t1, s4, 1
  beqz t1, 1f
  li s1, WR_DECERR_PAGE
  li s2, 0xD
1:
  add s1, s1, t2
  srli t1, s4, 1
  li t2, LAGS * 64
  mul t1, t1, t2
  add s1, s1, t1
  /* Dirty X, let the store drain into the cache, then fill five lines of its set. */
  sd s0, 0(s1)
  fence rw,rw
  li t1, WAY_STRIDE
  add t2, s1, t1
  ld a1, 0(t2)
  add t2, t2, t1
  ld a2, 0(t2)
  add t2, t2, t1
  ld a3, 0(t2)
  add t2, t2, t1
  ld a4, 0(t2)
  add t2, t2, t1
  ld a5, 0(t2)
  fence rw,rw
  li s3, 0
  li t0, 3
  li t1, 2
  bgeu s4, t1, 7f
  SWAP_LOOP 0
  j 8f
7:
  SWAP_LOOP 1
8:
  /* One more read: an error still recorded now was not read in the loop. */
  csrrw t3, CSR_WKBUSERR, t0
  andi t4, t3, 1
  add s3, s3, t4
  beqz s3, 9f
  li t1, 1
  bne s3, t1, 10f
  addi s0, s0, 1
  li t1, ROUNDS
  blt s0, t1, round
  li t0, WKCTRL_STREAM_PREFETCH
  csrs CSR_WKCTRL, t0
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
5:
  addi a0, s0, 0x300
  j wk_fail
6:
  addi a0, s0, 0x400
  j wk_fail
9:
  addi a0, s0, 0x100
  j wk_fail
10:
  addi a0, s0, 0x200
  j wk_fail
