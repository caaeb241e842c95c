/* Fletcher-64 over the 32-bit words of a 4 KiB buffer (integer checksum kernel resident in
 * the L1 caches): a warm-up pass, then timed passes measured with mcycle and minstret. The
 * program prints its IPC (x1000) with the requirement's target; the checksum is compared
 * with the value of the reference definition (modulo 2^32-1 after every word), computed
 * independently outside the program for this buffer. */
#include "wk_test.h"

#define WORDS 1024
#define PASSES 4
#define MOD32 0xFFFFFFFFull
#define EXPECTED 0xCD18FD003C7B8400ULL

static uint32_t buf[WORDS];

/* Sums are kept unreduced over the 4 KiB block (they stay below 2^53) and reduced at the
   end, which equals reducing after every word. */
static uint64_t __attribute__((noinline)) fletcher64(const uint32_t *d, int n) {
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

int main(void) {
  for (int i = 0; i < WORDS; i++) buf[i] = (uint32_t)(i * 2654435761u + 0x9E3779B9u);
  uint64_t sum = fletcher64(buf, WORDS);
  if (sum != EXPECTED) return 1;
  uint64_t c0 = wk_rdcycle();
  uint64_t i0 = wk_rdinstret();
  for (int p = 0; p < PASSES; p++) sum ^= fletcher64(buf, WORDS);
  uint64_t c1 = wk_rdcycle();
  uint64_t i1 = wk_rdinstret();
  if (sum != (PASSES % 2 ? 0 : EXPECTED)) return 2;
  uint64_t cycles = c1 - c0;
  uint64_t insns = i1 - i0;
  wk_report("fletcher64_cycles", cycles, "cycles", 0);
  wk_report("fletcher64_instret", insns, "instructions", 0);
  wk_report("fletcher64_ipc", cycles ? insns * 1000 / cycles : 0, "ipc_x1000", 1600);
  return 0;
}
