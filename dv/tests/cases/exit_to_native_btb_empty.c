// Bubbles on an EXIT x1 into translated return sites that only the BTB and
// return stack predict, with the fetch queue empty ahead of each exit
#include "lib.h"
#include "native.h"

asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl btb_callee\n"
  "btb_callee:\n"
  "  addi a4, a4, 1\n"
  "  ret\n");

#define WARM_ROUNDS     64
#define MEASURED_ROUNDS 32

// Both call sites sit in one loop, so the exit's block alternates between
// the two return sites and its next-fetch entry always holds the other one.
// Each return site's translation leaves for the guest code that follows it.
// A CSR write right before each call flushes the pipeline and refetches the
// call, so fetch starts again with an empty queue and cannot run ahead of
// the exit by the time it is decoded.
static uint64_t __attribute__((noinline, noclone)) run_rounds(uint64_t rounds)
{
  register uint64_t site_a asm("a3") = 0;
  register uint64_t callee asm("a4") = 0;
  register uint64_t site_b asm("a5") = 0;
  asm volatile (
    "  .balign 32\n"
    "  .globl window_begin\n"
    "window_begin:\n"
    "  csrw fflags, zero\n"
    "  jal ra, btb_callee\n"
    "  .globl btb_return_a\n"
    "btb_return_a:\n"
    "  addi a3, a3, 1\n"
    "  j btb_site_b\n"
    "  .balign 32\n"
    "  .globl btb_site_b\n"
    "btb_site_b:\n"
    "  csrw fflags, zero\n"
    "  jal ra, btb_callee\n"
    "  .globl btb_return_b\n"
    "btb_return_b:\n"
    "  addi a5, a5, 1\n"
    "  j btb_tail\n"
    "  .balign 32\n"
    "  .globl btb_tail\n"
    "btb_tail:\n"
    "  addi %[rounds], %[rounds], -1\n"
    "  bnez %[rounds], window_begin\n"
    "  .globl window_end\n"
    "window_end:\n"
    "  nop\n"
    : [rounds] "+r"(rounds), "+r"(site_a), "+r"(callee), "+r"(site_b)
    :
    : "ra", "t2", "memory");
  return site_a + callee + site_b;
}

int main(void)
{
  native_setup();
  uint64_t total = run_rounds(WARM_ROUNDS + MEASURED_ROUNDS);
  native_off();
  check(total == 4 * (WARM_ROUNDS + MEASURED_ROUNDS), 2);
  return 0;
}
