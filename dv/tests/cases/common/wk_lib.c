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

/* One line "PERF <name> <figure> <unit> target <target>"; the figure is printed, never
   judged by the program. */
void wk_report(const char *name, uint64_t figure, const char *unit, uint64_t target) {
  wk_puts("PERF ");
  wk_puts(name);
  wk_putc(' ');
  wk_putu(figure);
  wk_putc(' ');
  wk_puts(unit);
  wk_puts(" target ");
  wk_putu(target);
  wk_putc('\n');
}
