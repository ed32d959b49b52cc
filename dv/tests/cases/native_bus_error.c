// Design-review row 6 in native mode: an error response on a load refill inside
// a translated region rolls the region back, and the access fault is then taken
// precisely in guest mode. The bench answers the line at 0x8080_0000 with SLVERR.
#include "lib.h"
#include "native.h"

#define BAD_LINE 0x80800000ul

uint64_t xlate_error_mid(uint64_t a, uint64_t *p, uint64_t *bad);
uint64_t xlate_error_last(uint64_t a, uint64_t *p, uint64_t *bad);

static uint64_t buffer[8];
static volatile uint64_t faults;
static volatile uint64_t wrong;

asm(
"  .text\n"
"  .globl xlate_error_mid\n"
"xlate_error_mid:\n"
"  addi a0, a0, 1\n"
"  sd a0, 0(a1)\n"
"  ld t2, 0(a2)\n"
"  add a0, a0, t2\n"
"  slli t3, a0, 2\n"
"  add a0, a0, t3\n"
"  sd a0, 8(a1)\n"
"  ret\n"
"  .globl xlate_error_last\n"
"xlate_error_last:\n"
"  addi a0, a0, 2\n"
"  xori a0, a0, 0x71\n"
"  sd a0, 16(a1)\n"
"  ld t2, 8(a2)\n"
"  fence\n"
"  add a0, a0, t2\n"
"  ret\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 5 && (tval & ~0x3ful) == BAD_LINE) {
    faults++;
    regs[7] = 0x55;
    return epc + 4;
  }
  wrong++;
  printf_lite("unexpected trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  uint64_t value = 0x40;
  native_setup();
  for (int i = 0; i < 8; i++) {
    value = xlate_error_mid(value, buffer, (uint64_t *)BAD_LINE);
    value = xlate_error_last(value, buffer, (uint64_t *)BAD_LINE);
  }
  native_off();
  printf_lite("native_bus_error %lx faults %ld\n", value, faults);
  return faults == 16 && wrong == 0 ? 0 : 1;
}
