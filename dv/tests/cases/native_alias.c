// Loads hoisted above stores: a checking store that overlaps the protected load
// rolls the region back; pointers alternate between equal and distinct
#include "lib.h"
#include "native.h"

uint64_t xlate_alias_mid(uint64_t a, uint64_t *p, uint64_t *q);
uint64_t xlate_alias_last(uint64_t a, uint64_t *p, uint64_t *q);

static uint64_t buffer[16];

asm(
"  .text\n"
"  .globl xlate_alias_mid\n"
"xlate_alias_mid:\n"
"  addi a0, a0, 11\n"
"  sd a0, 0(a1)\n"
"  ld t2, 0(a2)\n"
"  add a0, a0, t2\n"
"  slli t3, a0, 1\n"
"  xor a0, a0, t3\n"
"  sw a0, 8(a2)\n"
"  lw t4, 12(a1)\n"
"  add a0, a0, t4\n"
"  ret\n"
"  .globl xlate_alias_last\n"
"xlate_alias_last:\n"
"  addi a0, a0, 5\n"
"  xori a0, a0, 0x3c\n"
"  sd a0, 16(a1)\n"
"  ld t2, 16(a2)\n"
"  fence\n"
"  add a0, a0, t2\n"
"  ret\n");

int main(void)
{
  uint64_t value = 7;
  native_setup();
  for (int i = 0; i < 12; i++) {
    uint64_t *p = buffer + (i & 1);
    uint64_t *q = buffer + ((i & 2) ? 1 : 0);
    value = xlate_alias_mid(value, p, q);
    value = xlate_alias_last(value, p, q);
  }
  native_off();
  printf_lite("native_alias %lx %lx\n", value, buffer[2]);
  return 0;
}
