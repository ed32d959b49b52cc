// Traps while loads wait for a drain or a refill
#include "lib.h"

#define MISS_BASE 0x81400000ul
#define MISS_STEP (4096ul + 128)

static volatile uint64_t trap_count;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause != 4 && cause != 6) {
    printf_lite("trap_retry: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
    exit(0x80 | (int)(cause & 0x3f));
  }
  trap_count++;
  regs[13] = 0xfa0 + cause;
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

int main(void)
{
  uint64_t sum = 0;
  for (uint64_t round = 0; round < 16; round++) {
    uint64_t x = MISS_BASE + round * 4 * MISS_STEP;
    uint64_t y = x + MISS_STEP;
    uint64_t z = y + MISS_STEP;
    uint64_t a, b, c;
    uint64_t value = 0x1234567890abcdeful + round;

    // A narrow store under a wide load waits for the drain; the misaligned
    // load beside it traps once it has its data
    asm volatile (
      "  sw %[value], 0(%[x])\n"
      "  ld %[a], 0(%[x])\n"
      "  ld a3, 1(%[y])\n"
      "  ld %[b], 8(%[z])\n"
      "  mv %[c], a3\n"
      : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c)
      : [value] "r"(value), [x] "r"(x), [y] "r"(y), [z] "r"(z)
      : "a3", "memory");
    sum += a + b * 3 + c * 5;

    // The waiting load one bundle ahead of the trapping one, and a younger
    // load of another missing line behind it
    asm volatile (
      "  sh %[value], 16(%[x])\n"
      "  ld %[a], 16(%[x])\n"
      "  sd %[value], 2(%[y])\n"
      "  ld %[b], 16(%[z])\n"
      "  ld %[c], 24(%[x])\n"
      : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c)
      : [value] "r"(value), [x] "r"(x), [y] "r"(y), [z] "r"(z)
      : "a3", "memory");
    sum += a + b * 7 + c * 11;

    // Two loads of a line that an older store is refilling, then a trap
    asm volatile (
      "  sd %[value], 32(%[z])\n"
      "  ld %[a], 40(%[z])\n"
      "  ld %[b], 32(%[z])\n"
      "  lw a3, 2(%[x])\n"
      "  ld %[c], 48(%[y])\n"
      : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c)
      : [value] "r"(value), [x] "r"(x), [y] "r"(y), [z] "r"(z)
      : "a3", "memory");
    sum += a + b * 13 + c * 17;
  }
  check(trap_count == 48, 2);
  printf_lite("trap_retry: %lx\n", sum);
  return 0;
}
