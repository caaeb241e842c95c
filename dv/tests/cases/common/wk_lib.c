/* Console output through the testbench device, for programs that print figures. */
#include "wk_test.h"

void wk_putc(int c) { WK_TBDEV_REG(WK_TBDEV_CONSOLE) = (uint64_t)(c & 0xFF); }

void wk_puts(const char *s) {
  while (*s) wk_putc(*s++);
}

void wk_putu(uint64_t v) {
  char buf[24];
  int n = 0;
  do {
    buf[n++] = (char)('0' + (v % 10));
    v /= 10;
  } while (v != 0);
  while (n > 0) wk_putc(buf[--n]);
}

/* One line "PERF <name> <figure> <unit> target <relation> <target>", judged by the top-level
   test flow (dv/tests/wk_progs.py), never by the program: the relation is ">=" (the figure must
   reach the target) or "<=" (it must not exceed it); "target none" is a figure printed only. */
static void wk_report_line(const char *name, uint64_t figure, const char *unit,
                           const char *relation, uint64_t target) {
  wk_puts("PERF ");
  wk_puts(name);
  wk_putc(' ');
  wk_putu(figure);
  wk_putc(' ');
  wk_puts(unit);
  wk_puts(" target ");
  if (relation) {
    wk_puts(relation);
    wk_putc(' ');
    wk_putu(target);
  } else {
    wk_puts("none");
  }
  wk_putc('\n');
}

/* A figure that must reach at least target (throughput); target 0 prints it only. */
void wk_report(const char *name, uint64_t figure, const char *unit, uint64_t target) {
  wk_report_line(name, figure, unit, target ? ">=" : 0, target);
}

/* A figure that must not exceed target (latency, bubbles, cycles per event). */
void wk_report_max(const char *name, uint64_t figure, const char *unit, uint64_t target) {
  wk_report_line(name, figure, unit, "<=", target);
}
