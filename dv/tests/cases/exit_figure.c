// Bubbles on predicted native EXITs into a translation and back to guest code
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

// The bench skips this many visits of window_begin (+window_skip)
#define WARM_ROUNDS     64
#define MEASURED_ROUNDS 32

// One loop for the warm-up and the measured rounds, so that no call, return
// or new branch target of the program lies between them. The bench opens its
// window at the loop head's visit after the warm-up rounds.
static uint64_t __attribute__((noinline, noclone)) run_rounds(uint64_t rounds)
{
  register uint64_t first asm("a3") = 0;
  register uint64_t second asm("a4") = 0;
  asm volatile (
    "  .balign 32\n"
    "  .globl window_begin\n"
    "window_begin:\n"
    "  jal ra, exit_first\n"
    "  addi %[rounds], %[rounds], -1\n"
    "  bnez %[rounds], window_begin\n"
    "  .globl window_end\n"
    "window_end:\n"
    "  nop\n"
    : [rounds] "+r"(rounds), "+r"(first), "+r"(second)
    :
    : "ra", "t2", "memory");
  return first + second;
}

int main(void)
{
  native_setup();
  uint64_t total = run_rounds(WARM_ROUNDS + MEASURED_ROUNDS);
  native_off();
  check(total == 2 * (WARM_ROUNDS + MEASURED_ROUNDS), 2);
  return 0;
}
