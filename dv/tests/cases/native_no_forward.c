// Loads over gated stores: full overlap forwards, partial overlap rolls back
#include "lib.h"
#include "native.h"

uint64_t xlate_forward_mid(uint64_t a, uint64_t *b);
uint64_t xlate_forward_last(uint64_t a, uint64_t *b);

static uint64_t buffer[8];

asm(
"  .text\n"
"  .globl xlate_forward_mid\n"
"xlate_forward_mid:\n"
"  addi a0, a0, 5\n"
"  sd a0, 0(a1)\n"
"  ld t2, 0(a1)\n"
"  sw a0, 8(a1)\n"
"  ld t3, 8(a1)\n"
"  add a0, t2, t3\n"
"  sh a0, 20(a1)\n"
"  lw t4, 20(a1)\n"
"  xor a0, a0, t4\n"
"  srli t5, a0, 4\n"
"  add a0, a0, t5\n"
"  ret\n"
"  .globl xlate_forward_last\n"
"xlate_forward_last:\n"
"  slli a0, a0, 1\n"
"  sb a0, 33(a1)\n"
"  addi a0, a0, 3\n"
"  xori a0, a0, 0x123\n"
"  lhu t3, 32(a1)\n"
"  fence\n"
"  add a0, a0, t3\n"
"  ret\n");

int main(void)
{
  uint64_t value = 0x9876;
  native_setup();
  for (int i = 0; i < 12; i++) {
    value = xlate_forward_mid(value, buffer);
    value = xlate_forward_last(value, buffer);
  }
  native_off();
  printf_lite("native_no_forward %lx %lx\n", value, buffer[4]);
  return 0;
}
