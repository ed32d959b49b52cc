// Figure: cycles from a guest call to the first bundle of its translation, when
// the lookup hits
#include "lib.h"
#include "native.h"
#ifdef PREFETCH
#include "prefetch.h"
#endif

uint64_t xlate_lookup_target(uint64_t a);

asm(
"  .text\n"
"  .globl lookup_loop\n"
"lookup_loop:\n"
"  mv t3, ra\n"
"1:\n"
"  call xlate_lookup_target\n"
"  addi a1, a1, -1\n"
"  bnez a1, 1b\n"
"  mv ra, t3\n"
"  ret\n"
"  .balign 64\n"
"  .globl xlate_lookup_target\n"
"xlate_lookup_target:\n"
"  addi a0, a0, 1\n"
"  ret\n");

uint64_t lookup_loop(uint64_t a, uint64_t count);

int main(void)
{
  uint64_t value;
  native_setup();
#ifdef PREFETCH
  prefetch_on(PREFETCH_DEFAULT);
#endif
  value = lookup_loop(0, 300);
  native_off();
  return value == 300 ? 0 : 1;
}
