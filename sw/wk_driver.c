/*
 * wk_driver.c: machine-mode driver of the bus-error status and the prefetch enables
 * (see wk_driver.h and doc/registers.rst).
 */
#include "wk_driver.h"

#include "wk_csr.h"

bool wk_bus_error_read(struct wk_bus_error *err) {
  const unsigned long status = wk_csr_read(WK_CSR_WKBUSERR);
  err->pending = (status & WK_WKBUSERR_PENDING) != 0;
  err->overflow = (status & WK_WKBUSERR_OVERFLOW) != 0;
  err->resp = (uint8_t)((status & WK_WKBUSERR_RESP_MASK) >> WK_WKBUSERR_RESP_SHIFT);
  err->axi_id = (uint8_t)((status & WK_WKBUSERR_ID_MASK) >> WK_WKBUSERR_ID_SHIFT);
  err->line_addr = wk_csr_read(WK_CSR_WKBUSERRADDR) & WK_WKBUSERRADDR_MASK;
  return err->pending;
}

void wk_bus_error_clear(void) {
  /* Write-one-to-clear: csrw, so that only the bits given are written as ones. */
  wk_csr_write(WK_CSR_WKBUSERR, WK_WKBUSERR_PENDING | WK_WKBUSERR_OVERFLOW);
}

bool wk_bus_error_take(struct wk_bus_error *err) {
  const bool pending = wk_bus_error_read(err);
  if (pending) wk_bus_error_clear();
  return pending;
}

unsigned long wk_prefetch_get(void) { return wk_csr_read(WK_CSR_WKCTRL) & WK_WKCTRL_ALL; }

void wk_prefetch_set(unsigned long enables) {
  wk_csr_write(WK_CSR_WKCTRL, enables & WK_WKCTRL_ALL);
}

void wk_prefetch_enable(unsigned long bits) { wk_csr_set(WK_CSR_WKCTRL, bits & WK_WKCTRL_ALL); }

void wk_prefetch_disable(unsigned long bits) { wk_csr_clear(WK_CSR_WKCTRL, bits & WK_WKCTRL_ALL); }
