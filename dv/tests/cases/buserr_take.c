/* The driver's take (wk_bus_error_take, sw/wk_driver.h) against a second write-back error
 * arriving while it takes the first. Each round fills the cache sets of two lines with clean
 * lines, so that no other dirty line is evicted later, dirties one line X1 of a page whose
 * writes answer SLVERR and one line X2 of a page whose writes answer DECERR (the memory agent's
 * +axi_wr_slverr and +axi_wr_decerr: their fills are normal reads), evicts both with loads of
 * eight fresh lines of each set (misses in flight together choose their victims by the
 * pseudo-LRU bits and then by way order, so one per way is not enough), then calls the take again and again, with a store to the
 * testbench device after each call. The memory agent (+axi_errb_lag=1:23) sends the two
 * erroring write responses one after the other, each a swept number of AXI cycles (1 to 23,
 * the next value for each response) after the response of a device store issued after the
 * previous one, so over the rounds the second error arrives at every AXI cycle of the take
 * that returns the first. Both write-backs wait in the two-line write-back buffer until then,
 * hence the clean sets. Every error must be returned exactly once: as a record with its page's
 * response and its line (the address belongs to the record), or, when it arrived while the
 * other was still recorded, as the OVERFLOW of the record returned; never twice. Fail codes:
 * 0x100 + k round k returned fewer than two errors, 0x200 + k an error twice, 0x300 + k a
 * record whose response and line do not belong together, 0x500 an error left after the last
 * round. The bus-error values are the core's own, so the program runs on the core only. */
#include <stdbool.h>
#include <stdint.h>

#include "wk_csr.h"
#include "wk_driver.h"
#include "wk_test.h"

#define WR_SLVERR_PAGE 0x80800000UL
#define WR_DECERR_PAGE 0x80801000UL
#define WAY_STRIDE 8192UL
#define LAGS 23
#define ROUNDS (2 * LAGS)
#define MIN_ITER 16
#define MAX_ITER 400

static inline void fence_rw(void) { __asm__ volatile("fence rw,rw" ::: "memory"); }

/* Loads of the lines x + i * WAY_STRIDE, i = first..last, of x's cache set (each misses). */
static void fill_set(uintptr_t x, uintptr_t first, uintptr_t last) {
  for (uintptr_t i = first; i <= last; i++) (void)*(volatile uint64_t *)(x + i * WAY_STRIDE);
}

int main(void) {
  wk_csr_clear(WK_CSR_WKCTRL, WK_WKCTRL_STREAM_PREFETCH);
  for (unsigned k = 0; k < ROUNDS; k++) {
    const uintptr_t x1 = WR_SLVERR_PAGE + 64UL * k;
    const uintptr_t x2 = WR_DECERR_PAGE + 64UL * k;
    unsigned n1 = 0;
    unsigned n2 = 0;
    unsigned n_overflow = 0;
    /* Clean lines fill both sets first: no other dirty line is evicted while the two
       erroring write-backs wait for a device store (the write-back buffer has two lines). */
    fill_set(x1, 1, 8);
    fill_set(x2, 1, 8);
    fence_rw();
    *(volatile uint64_t *)x1 = k;
    *(volatile uint64_t *)x2 = k;
    fence_rw();
    fill_set(x1, 9, 16);
    fill_set(x2, 9, 16);
    fence_rw();
    for (unsigned j = 0; j < MAX_ITER; j++) {
      struct wk_bus_error e;
      if (wk_bus_error_take(&e)) {
        if (e.resp == WK_BRESP_SLVERR && e.line_addr == x1) {
          n1++;
        } else if (e.resp == WK_BRESP_DECERR && e.line_addr == x2) {
          n2++;
        } else {
          wk_fail(0x300 + k);
        }
        if (e.overflow) n_overflow++;
      }
      WK_TBDEV_REG(WK_TBDEV_SCRATCH) = j;
      if (j >= MIN_ITER && n1 + n2 + n_overflow >= 2) break;
    }
    if (n1 > 1 || n2 > 1 || n_overflow > 1) wk_fail(0x200 + k);
    if (n1 + n2 + n_overflow != 2) wk_fail(0x100 + k);
  }
  {
    struct wk_bus_error e;
    if (wk_bus_error_take(&e)) wk_fail(0x500);
  }
  wk_csr_set(WK_CSR_WKCTRL, WK_WKCTRL_STREAM_PREFETCH);
  return 0;
}
