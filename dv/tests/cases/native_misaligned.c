// Misaligned accesses inside translated regions: the region rolls back and the
// exception is then taken precisely in guest mode
#include "lib.h"
#include "native.h"

uint64_t xlate_misaligned_mid(uint64_t a, uint64_t *b);
uint64_t xlate_misaligned_last(uint64_t a, uint64_t *b);

static uint64_t buffer[8];
static uint64_t traps;

asm(
"  .text\n"
"  .globl xlate_misaligned_mid\n"
"xlate_misaligned_mid:\n"
"  add a0, a0, a0\n"
"  ld t2, 0(a1)\n"
"  xor a0, a0, t2\n"
"  andi t3, a0, 1\n"
"  add t4, a1, t3\n"
"  ld t5, 8(t4)\n"
"  add a0, a0, t5\n"
"  slli t6, a0, 2\n"
"  sub a0, t6, a0\n"
"  sd a0, 16(a1)\n"
"  addi a0, a0, 1\n"
"  ret\n"
"  .globl xlate_misaligned_last\n"
"xlate_misaligned_last:\n"
"  addi a0, a0, 9\n"
"  srli t3, a0, 3\n"
"  andi t3, t3, 2\n"
"  add t4, a1, t3\n"
"  add a0, a0, t3\n"
"  sw a0, 24(t4)\n"
"  fence\n"
"  ret\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == 4 || cause == 6) {
    traps++;
    return epc + 4;
  }
  printf_lite("unexpected trap cause %lx epc %lx\n", cause, epc);
  exit(0x80 | (int)cause);
}

int main(void)
{
  uint64_t value = 3;
  for (int i = 0; i < 8; i++) {
    buffer[i] = 0x1111111111111111ull * (uint64_t)(i + 1);
  }
  native_setup();
  for (int i = 0; i < 12; i++) {
    value = xlate_misaligned_mid(value, buffer);
    value = xlate_misaligned_last(value, buffer);
  }
  native_off();
  printf_lite("native_misaligned %lx traps %ld\n", value, traps);
  return 0;
}
