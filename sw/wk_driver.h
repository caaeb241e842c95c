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

/* Reads the bus-error status; returns true when an error is pending. */
bool wk_bus_error_read(struct wk_bus_error *err);

/* Clears the recorded error (PENDING and OVERFLOW); the interrupt output falls. An error that
 * arrives in the same cycle is recorded after the clear and stays pending. */
void wk_bus_error_clear(void);

/* Reads the error and clears it in one step; returns true when one was pending. */
bool wk_bus_error_take(struct wk_bus_error *err);

/* Prefetch enables: a mask of WK_WKCTRL_* bits. */
unsigned long wk_prefetch_get(void);
void wk_prefetch_set(unsigned long enables);
void wk_prefetch_enable(unsigned long bits);
void wk_prefetch_disable(unsigned long bits);

#endif /* WK_DRIVER_H */
