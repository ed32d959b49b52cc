// Bubbles on predicted native EXITs: a guest call enters the translation of
// exit_first, whose EXIT through t2 lands in the translation of exit_second,
// whose EXIT x1 returns to the guest loop
#include "lib.h"
#include "native.h"

asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl exit_first\n"
  "exit_first:\n"
  "  addi a3, a3, 1\n"
  "  j exit_second\n"
  "  .balign 64\n"
  "  .globl exit_second\n"
  "exit_second:\n"
  "  addi a4, a4, 1\n"
  "  ret\n");

#define WARM_ROUNDS     16
#define MEASURED_ROUNDS 32

static uint64_t __attribute__((noinline, noclone)) run_rounds(uint64_t rounds)
{
  register uint64_t first asm("a3") = 0;
  register uint64_t second asm("a4") = 0;
  asm volatile (
    "  .balign 32\n"
    "1:\n"
    "  jal ra, exit_first\n"
    "  addi %[rounds], %[rounds], -1\n"
    "  bnez %[rounds], 1b\n"
    : [rounds] "+r"(rounds), "+r"(first), "+r"(second)
    :
    : "ra", "t2", "memory");
  return first + second;
}

int main(void)
{
  native_setup();
  uint64_t total = run_rounds(WARM_ROUNDS);
  asm volatile (".globl window_begin\nwindow_begin:\nnop" ::: "memory");
  total += run_rounds(MEASURED_ROUNDS);
  asm volatile (".globl window_end\nwindow_end:\nnop" ::: "memory");
  native_off();
  check(total == 2 * (WARM_ROUNDS + MEASURED_ROUNDS), 2);
  return 0;
}
