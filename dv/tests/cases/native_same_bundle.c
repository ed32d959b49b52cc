// Case B6: a store in LS0 and a load in LS1 of one bundle, the load feeding an
// ALU of the same bundle. Overlap, full or partial, makes the bundle illegal
// and the region rolls back; disjoint addresses run natively.
#include "lib.h"
#include "native.h"

uint64_t xlate_pair_full(uint64_t a, uint64_t *p, uint64_t *q, uint64_t b);
uint64_t xlate_pair_partial(uint64_t a, uint64_t *p, uint64_t *q, uint64_t b);

static uint64_t buffer[8];

asm(
"  .text\n"
"  .globl xlate_pair_full\n"
"xlate_pair_full:\n"
"  sd a0, 0(a1)\n"
"  ld t2, 0(a2)\n"
"  add t3, t2, a3\n"
"  add a0, a0, t3\n"
"  ret\n"
"  .globl xlate_pair_partial\n"
"xlate_pair_partial:\n"
"  sw a0, 4(a1)\n"
"  ld t2, 0(a2)\n"
"  xor t3, t2, a3\n"
"  add a0, a0, t3\n"
"  ret\n");

int main(void)
{
  uint64_t value = 0x77;
  for (int i = 0; i < 8; i++) {
    buffer[i] = 0x0101010101010101ull * (uint64_t)i;
  }
  native_setup();
  for (int i = 0; i < 12; i++) {
    uint64_t *q = buffer + ((i & 1) ? 0 : 2);
    value = xlate_pair_full(value, buffer, q, (uint64_t)i);
    value = xlate_pair_partial(value, buffer, q, (uint64_t)i);
  }
  native_off();
  printf_lite("native_same_bundle %lx\n", value);
  return 0;
}
