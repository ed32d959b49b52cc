// Self-modifying code: a routine is rewritten, made visible by FENCE.I and run again
#include "lib.h"

typedef uint64_t (*routine_t)(uint64_t);

static uint32_t code[16] __attribute__((aligned(64)));

static void write_routine(int32_t increment)
{
  // addi a0, a0, increment ; ret
  code[0] = ((uint32_t)(increment & 0xfff) << 20) | (10 << 15) | (10 << 7) | 0x13;
  code[1] = 0x00008067;
  asm volatile ("fence.i" ::: "memory");
}

int main(void)
{
  routine_t routine = (routine_t)(uintptr_t)code;
  uint64_t total = 0;
  for (int round = 1; round <= 8; round++) {
    write_routine(round * 3 - 7);
    uint64_t result = routine(1000);
    check(result == (uint64_t)(1000 + round * 3 - 7), round);
    total += result;
  }

  // Patch one instruction of running code in place
  for (int round = 0; round < 4; round++) {
    code[0] = ((uint32_t)(round & 0xfff) << 20) | (10 << 15) | (10 << 7) | 0x13;
    asm volatile ("fence.i" ::: "memory");
    total += routine(round);
    check(routine(5) == (uint64_t)(5 + round), 30 + round);
  }
  printf_lite("fencei total %lu\n", total);
  return 0;
}
