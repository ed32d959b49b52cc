// A bus error on the refill that started runahead from a native bundle held
// in E4. The episode ends when the error returns, the region rolls back to
// its checkpoint and runs again, and the access fault is then taken precisely
// in guest mode. Calls on good missing lines between them start ordinary
// episodes from E4. The bench answers the line at 0x8080_0000 with SLVERR.
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_error\n"
  "ra_error:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_error_region\n"
  "ra_error_region:\n"
  "  ld t2, 0(a0)\n"
  "  add a3, t2, a4\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

#define BAD_LINE 0x80800000ul
#define LINE_BASE 0x81000000ul
#define CALLS 8

static volatile uint64_t faults;
static volatile uint64_t wrong;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 5 && (tval & ~0x3ful) == BAD_LINE) {
    faults++;
    regs[7] = 0x55;
    return epc + 4;
  }
  wrong++;
  printf_lite("runahead_held_bus_error: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t call(uint64_t line, uint64_t count)
{
  register uint64_t a0 asm("a0") = line;
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = count;
  asm volatile ("call ra_error" : "+r"(a0), "=r"(a3), "+r"(a4) :: "ra", "t2", "memory");
  return a3;
}

int main(void)
{
  native_setup();
  native_setup_runahead(8);
  int bad = 0;
  for (uint64_t i = 0; i < CALLS; i++) {
    uint64_t good = call(LINE_BASE + 4096 * i, i);
    check(good == i + 1, 2);
    uint64_t result = call(BAD_LINE + 8 * (i & 7), i);
    if (result != 0x55 + i + 1) {
      printf_lite("runahead_held_bus_error: call %lu result %lx\n", i, result);
      bad++;
    }
  }
  native_off();
  printf_lite("runahead_held_bus_error: %lu faults\n", faults);
  check(bad == 0, 3);
  check(faults == CALLS && wrong == 0, 4);
  return 0;
}
