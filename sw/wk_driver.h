/*
 * wk_driver.h: small machine-mode driver of Wicklow-CPU's custom registers: the bus-error
 * status of write-backs (doc/registers.rst, wkbuserr and wkbuserraddr) and the prefetch
 * enables (wkctrl). Every function must run in M mode.
 */
#ifndef WK_DRIVER_H
#define WK_DRIVER_H

#include <stdbool.h>
#include <stdint.h>

/* The recorded write-back error, as read from wkbuserr and wkbuserraddr. */
struct wk_bus_error {
  bool pending;       /* an error is recorded (bus_error_irq is high) */
  bool overflow;      /* a further error arrived after the recorded one */
  uint8_t resp;       /* BRESP: WK_BRESP_SLVERR or WK_BRESP_DECERR */
  uint8_t axi_id;     /* AXI write ID */
  uint64_t line_addr; /* physical address of the 64-byte line */
};

/* Reads the bus-error status without clearing it; returns true when an error is pending (the
 * address belongs to the record only then: it does not change while PENDING is set). */
bool wk_bus_error_read(struct wk_bus_error *err);

/* Clears the record present when the clear reads the register (PENDING and OVERFLOW), whether
 * or not it was read before: use wk_bus_error_take to lose none. An error that arrives after
 * that read is recorded after the clear and stays pending. */
void wk_bus_error_clear(void);

/* Takes the recorded error; returns true when one was pending. A read of wkbuserr; when PENDING
 * is set, a read of wkbuserraddr (the record does not change while PENDING is set) and one
 * csrrw that reads wkbuserr and clears what it read: *err is that value (OVERFLOW as of the
 * csrrw) with that address. An error that arrives during the take is recorded after the clear
 * and returned by the next take, so every error is returned exactly once, as a record or as
 * the OVERFLOW of one. The address belongs to the record as long as nothing else clears
 * wkbuserr during the take: take from one context (the bus-error interrupt handler, or with
 * that interrupt masked). */
bool wk_bus_error_take(struct wk_bus_error *err);

/* Prefetch enables: a mask of WK_WKCTRL_* bits. */
unsigned long wk_prefetch_get(void);
void wk_prefetch_set(unsigned long enables);
void wk_prefetch_enable(unsigned long bits);
void wk_prefetch_disable(unsigned long bits);

#endif /* WK_DRIVER_H */
