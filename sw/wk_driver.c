/*
 * wk_driver.c: machine-mode driver of the bus-error status and the prefetch enables
 * (see wk_driver.h and doc/registers.rst).
 */
#include "wk_driver.h"

#include "wk_csr.h"

static void wk_bus_error_fields(unsigned long status, struct wk_bus_error *err) {
  err->pending = (status & WK_WKBUSERR_PENDING) != 0;
  err->overflow = (status & WK_WKBUSERR_OVERFLOW) != 0;
  err->resp = (uint8_t)((status & WK_WKBUSERR_RESP_MASK) >> WK_WKBUSERR_RESP_SHIFT);
  err->axi_id = (uint8_t)((status & WK_WKBUSERR_ID_MASK) >> WK_WKBUSERR_ID_SHIFT);
}

bool wk_bus_error_read(struct wk_bus_error *err) {
  wk_bus_error_fields(wk_csr_read(WK_CSR_WKBUSERR), err);
  err->line_addr = wk_csr_read(WK_CSR_WKBUSERRADDR) & WK_WKBUSERRADDR_MASK;
  return err->pending;
}

void wk_bus_error_clear(void) {
  /* Write-one-to-clear: csrw, so that only the bits given are written as ones. */
  wk_csr_write(WK_CSR_WKBUSERR, WK_WKBUSERR_PENDING | WK_WKBUSERR_OVERFLOW);
}

bool wk_bus_error_take(struct wk_bus_error *err) {
  /* The record does not change while PENDING is set: the address read after a read with
     PENDING belongs to the record that the read-and-clear returns. The read-and-clear is one
     csrrw: an error that arrives between its read and its write is not cleared. */
  const unsigned long peek = wk_csr_read(WK_CSR_WKBUSERR);
  if ((peek & WK_WKBUSERR_PENDING) == 0) {
    wk_bus_error_fields(peek, err);
    err->line_addr = 0;
    return false;
  }
  err->line_addr = wk_csr_read(WK_CSR_WKBUSERRADDR) & WK_WKBUSERRADDR_MASK;
  wk_bus_error_fields(wk_csr_swap(WK_CSR_WKBUSERR, WK_WKBUSERR_PENDING | WK_WKBUSERR_OVERFLOW),
                      err);
  return err->pending;
}

unsigned long wk_prefetch_get(void) { return wk_csr_read(WK_CSR_WKCTRL) & WK_WKCTRL_ALL; }

void wk_prefetch_set(unsigned long enables) {
  wk_csr_write(WK_CSR_WKCTRL, enables & WK_WKCTRL_ALL);
}

void wk_prefetch_enable(unsigned long bits) { wk_csr_set(WK_CSR_WKCTRL, bits & WK_WKCTRL_ALL); }

void wk_prefetch_disable(unsigned long bits) { wk_csr_clear(WK_CSR_WKCTRL, bits & WK_WKCTRL_ALL); }
