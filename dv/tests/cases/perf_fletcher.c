/* Fletcher-64 over the 32-bit words of a 4 KiB buffer (integer checksum kernel resident in
 * the L1 caches): a warm-up pass, then timed passes measured with mcycle and minstret. The
 * program prints its IPC (x1000) with the requirement's target; the checksum is compared
 * with the value of the reference definition (modulo 2^32-1 after every word), computed
 * independently outside the program for this buffer. The warm-up also runs the timed loop
 * once untimed, so that its call and loop branches are in the predictor when timing starts
 * and the figure does not depend on when the first of them resolves. */
#include "wk_test.h"

#define WORDS 1024
#define PASSES 4
#define MOD32 0xFFFFFFFFull
#define EXPECTED 0xCD18FD003C7B8400ULL

static uint32_t buf[WORDS];

/* Sums are kept unreduced over the 4 KiB block (they stay below 2^53) and reduced at the
   end, which equals reducing after every word. noipa keeps the compiler from proving the
   function pure from its body: it would then merge the identical timed calls into one
   result and drop them, leaving nothing between the counter reads. */
static uint64_t __attribute__((noipa)) fletcher64(const uint32_t *d, int n) {
  uint64_t s1 = 0;
  uint64_t s2 = 0;
  for (int i = 0; i < n; i += 2) {
    s1 += d[i];
    s2 += s1;
    s1 += d[i + 1];
    s2 += s1;
  }
  s1 %= MOD32;
  s2 %= MOD32;
  return (s2 << 32) | s1;
}

/* Sum of the checksums of PASSES passes: the timed loop. */
static uint64_t __attribute__((noipa)) run_passes(void) {
  uint64_t sum = 0;
  for (int p = 0; p < PASSES; p++) sum += fletcher64(buf, WORDS);
  return sum;
}

int main(void) {
  for (int i = 0; i < WORDS; i++) buf[i] = (uint32_t)(i * 2654435761u + 0x9E3779B9u);
  if (fletcher64(buf, WORDS) != EXPECTED) return 1;
  if (run_passes() != PASSES * EXPECTED) return 2;
  uint64_t c0 = wk_rdcycle();
  uint64_t i0 = wk_rdinstret();
  uint64_t sum = run_passes();
  uint64_t c1 = wk_rdcycle();
  uint64_t i1 = wk_rdinstret();
  if (sum != PASSES * EXPECTED) return 3;
  uint64_t cycles = c1 - c0;
  uint64_t insns = i1 - i0;
  wk_report("fletcher64_cycles", cycles, "cycles", 0);
  wk_report("fletcher64_instret", insns, "instructions", 0);
  wk_report("fletcher64_ipc", cycles ? insns * 1000 / cycles : 0, "ipc_x1000", 1600);
  return 0;
}
