// Design-review row 4 in native mode: store then load of the same bytes at
// distances of one to four bundles, full overlap (forwarded from the gated store)
// and partial overlap (a rollback, then the pair runs in guest mode)
#include "lib.h"
#include "native.h"

uint64_t xlate_sl_full_0(uint64_t a, uint64_t *p);
uint64_t xlate_sl_partial_0(uint64_t a, uint64_t *p);
uint64_t xlate_sl_full_1(uint64_t a, uint64_t *p);
uint64_t xlate_sl_partial_1(uint64_t a, uint64_t *p);
uint64_t xlate_sl_full_2(uint64_t a, uint64_t *p);
uint64_t xlate_sl_partial_2(uint64_t a, uint64_t *p);
uint64_t xlate_sl_full_3(uint64_t a, uint64_t *p);
uint64_t xlate_sl_partial_3(uint64_t a, uint64_t *p);

static uint64_t buffer[8];

asm(
"  .text\n"
"  .globl xlate_sl_full_0\n"
"xlate_sl_full_0:\n"
"  addi a0, a0, 1\n"
"  sd a0, 0(a1)\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_partial_0\n"
"xlate_sl_partial_0:\n"
"  addi a0, a0, 1\n"
"  sw a0, 4(a1)\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_full_1\n"
"xlate_sl_full_1:\n"
"  addi a0, a0, 1\n"
"  sd a0, 0(a1)\n"
"  addi t3, a0, 1\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_partial_1\n"
"xlate_sl_partial_1:\n"
"  addi a0, a0, 1\n"
"  sw a0, 4(a1)\n"
"  addi t3, a0, 1\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_full_2\n"
"xlate_sl_full_2:\n"
"  addi a0, a0, 1\n"
"  sd a0, 0(a1)\n"
"  addi t3, a0, 1\n"
"  addi t4, a0, 2\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_partial_2\n"
"xlate_sl_partial_2:\n"
"  addi a0, a0, 1\n"
"  sw a0, 4(a1)\n"
"  addi t3, a0, 1\n"
"  addi t4, a0, 2\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_full_3\n"
"xlate_sl_full_3:\n"
"  addi a0, a0, 1\n"
"  sd a0, 0(a1)\n"
"  addi t3, a0, 1\n"
"  addi t4, a0, 2\n"
"  addi t5, a0, 3\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n"
"  .globl xlate_sl_partial_3\n"
"xlate_sl_partial_3:\n"
"  addi a0, a0, 1\n"
"  sw a0, 4(a1)\n"
"  addi t3, a0, 1\n"
"  addi t4, a0, 2\n"
"  addi t5, a0, 3\n"
"  ld t2, 0(a1)\n"
"  add a0, a0, t2\n"
"  ret\n");

typedef uint64_t (*routine_t)(uint64_t, uint64_t *);

// Warm-up calls for each routine. The lookup refill engine takes one miss and
// holds one more, so a routine that is looked up behind other misses can run in
// guest mode for several visits. The count is fixed because the reference runs
// the same calls in step with the core.
#define WARM_CALLS 32

int main(void)
{
  static routine_t const routines[8] = {
    xlate_sl_full_0, xlate_sl_partial_0, xlate_sl_full_1, xlate_sl_partial_1,
    xlate_sl_full_2, xlate_sl_partial_2, xlate_sl_full_3, xlate_sl_partial_3,
  };
  uint64_t value = 0x3333;
  native_setup();

  // Warm-up
  for (int r = 0; r < 8; r++) {
    for (int i = 0; i < WARM_CALLS; i++) {
      value = routines[r](value, buffer + (r & 3));
    }
  }

  // Checked rounds
  asm volatile (".globl checked_begin\nchecked_begin:\nnop" ::: "memory");
  for (int i = 0; i < 6; i++) {
    value = xlate_sl_full_0(value, buffer + 0);
    value = xlate_sl_partial_0(value, buffer + 1);
    value = xlate_sl_full_1(value, buffer + 2);
    value = xlate_sl_partial_1(value, buffer + 3);
    value = xlate_sl_full_2(value, buffer + 0);
    value = xlate_sl_partial_2(value, buffer + 1);
    value = xlate_sl_full_3(value, buffer + 2);
    value = xlate_sl_partial_3(value, buffer + 3);
  }
  asm volatile (".globl checked_end\nchecked_end:\nnop" ::: "memory");
  native_off();
  printf_lite("native_store_load %lx\n", value);
  return 0;
}
