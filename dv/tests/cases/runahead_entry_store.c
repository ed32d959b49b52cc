// Strided copy with each missing load stored from its own bundle
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define LINES 256
#define PAIRS (LINES / 2)
#define ADDEND 0x1000ul
#define WARM_BASE 0x81800000ul

// a0 source, a2 count, a3 destination, a4 addend
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_store_loop\n"
  "ra_store_loop:\n"
  "  fld ft5, 0(a0)\n"
  "  fsd ft5, 0(a3)\n"
  "  ld t0, 64(a0)\n"
  "  add t1, t0, a4\n"
  "  sd t1, 8(a3)\n"
  "  addi a0, a0, 128\n"
  "  addi a3, a3, 16\n"
  "  addi a2, a2, -1\n"
  "  bnez a2, ra_store_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

// One value at the start of each line
#define LINE_VALUE(i) (0x5a0000000000ul + 0x10001ul * (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)
#define LINES_16(i) LINES_4(i), LINES_4(i + 4), LINES_4(i + 8), LINES_4(i + 12)
#define LINES_64(i) LINES_16(i), LINES_16(i + 16), LINES_16(i + 32), LINES_16(i + 48)

static const uint64_t source[LINES * 8] __attribute__((aligned(4096))) = {
  LINES_64(0), LINES_64(64), LINES_64(128), LINES_64(192)
};
static uint64_t copied[LINES] IN_IMAGE __attribute__((aligned(64)));
static uint64_t warm_copied[8] IN_IMAGE;

static void store_loop(const uint64_t *from, uint64_t count, uint64_t *to)
{
  register uint64_t a0 asm("a0") = (uint64_t)from;
  register uint64_t a2 asm("a2") = count;
  register uint64_t a3 asm("a3") = (uint64_t)to;
  register uint64_t a4 asm("a4") = ADDEND;
  asm volatile ("call ra_store_loop" : "+r"(a0), "+r"(a2), "+r"(a3) : "r"(a4) : "ra", "t0", "t1", "ft5", "memory");
}

int main(void)
{
  native_setup();
  native_setup_runahead(16);

  // The first call runs in guest mode and installs the lookup entry
  for (int i = 0; i < 4; i++) {
    store_loop((const uint64_t *)(WARM_BASE + 4096ul * i), 1, warm_copied);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }

  // The destination lines are cached first, so only the source misses
  uint64_t touched = 0;
  for (int i = 0; i < LINES; i += 8) {
    touched += *(volatile uint64_t *)&copied[i];
  }
  store_loop(source, PAIRS, copied);
  native_off();

  uint64_t sum = touched;
  for (int i = 0; i < LINES; i++) {
    uint64_t expected = source[8 * i] + (i % 2 ? ADDEND : 0);
    check(copied[i] == expected, 2);
    sum += copied[i];
  }
  printf_lite("runahead_entry_store: sum %lx\n", sum);
  return 0;
}
