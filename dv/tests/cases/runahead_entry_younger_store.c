// Two strided sums whose loop misses in the held bundle and in the next one,
// which stores its value and reads it back
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define LINES 256
#define WARM_BASE 0x81800000ul

// a0 first array, a1 second array, a2 count, a3 sum of the first, a4 sum of
// the second read back through the word at a5
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_younger_store_loop\n"
  "ra_younger_store_loop:\n"
  "  ld t0, 0(a0)\n"
  "  add a3, a3, t0\n"
  "  ld t1, 0(a1)\n"
  "  sd t1, 0(a5)\n"
  "  ld t2, 0(a5)\n"
  "  add a4, a4, t2\n"
  "  addi a0, a0, 64\n"
  "  addi a1, a1, 64\n"
  "  addi a2, a2, -1\n"
  "  bnez a2, ra_younger_store_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

// One value at the start of each line
#define LINE_VALUE(base, i) ((base) + (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(b, i) LINE_VALUE(b, i), LINE_VALUE(b, i + 1), LINE_VALUE(b, i + 2), LINE_VALUE(b, i + 3)
#define LINES_16(b, i) LINES_4(b, i), LINES_4(b, i + 4), LINES_4(b, i + 8), LINES_4(b, i + 12)
#define LINES_64(b, i) LINES_16(b, i), LINES_16(b, i + 16), LINES_16(b, i + 32), LINES_16(b, i + 48)

static const uint64_t first[LINES * 8] __attribute__((aligned(4096))) = {
  LINES_64(0x500, 0), LINES_64(0x500, 64), LINES_64(0x500, 128), LINES_64(0x500, 192)
};
static const uint64_t second[LINES * 8] __attribute__((aligned(4096))) = {
  LINES_64(0x70000, 0), LINES_64(0x70000, 64), LINES_64(0x70000, 128), LINES_64(0x70000, 192)
};

static uint64_t scratch[8] __attribute__((aligned(64)));

static uint64_t younger_loop(const uint64_t *a, const uint64_t *b, uint64_t count, uint64_t *second_sum)
{
  register uint64_t a0 asm("a0") = (uint64_t)a;
  register uint64_t a1 asm("a1") = (uint64_t)b;
  register uint64_t a2 asm("a2") = count;
  register uint64_t a3 asm("a3") = 0;
  register uint64_t a4 asm("a4") = 0;
  register uint64_t a5 asm("a5") = (uint64_t)scratch;
  asm volatile ("call ra_younger_store_loop" : "+r"(a0), "+r"(a1), "+r"(a2), "+r"(a3), "+r"(a4), "+r"(a5) : :
                "ra", "t0", "t1", "t2", "memory");
  *second_sum = a4;
  return a3;
}

int main(void)
{
  native_setup();
  native_setup_runahead(16);

  // The first call runs in guest mode and installs the lookup entry
  uint64_t warm = 0;
  for (int i = 0; i < 4; i++) {
    uint64_t other;
    warm += younger_loop((const uint64_t *)(WARM_BASE + 4096ul * i),
                         (const uint64_t *)(WARM_BASE + 4096ul * i + 2048), 1, &other);
    warm += other;
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
  uint64_t second_sum;
  uint64_t first_sum = younger_loop(first, second, LINES, &second_sum);
  native_off();

  // The sums of base + i over 256 lines
  check(warm == 0, 2);
  check(first_sum == 256ul * 0x500 + 32640, 3);
  check(second_sum == 256ul * 0x70000 + 32640, 4);
  check(scratch[0] == 0x70000 + 255, 5);
  return 0;
}
