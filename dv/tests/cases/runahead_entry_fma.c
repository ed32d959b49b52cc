// Strided FP sum with each missing load read by an FMA of its own bundle
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define LINES 256
#define WARM_BASE 0x81800000ul

// a0 address, a2 count, fa0 sum, fa1 scale
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_fma_loop\n"
  "ra_fma_loop:\n"
  "  fld ft0, 0(a0)\n"
  "  fmadd.d fa0, ft0, fa1, fa0\n"
  "  addi a0, a0, 64\n"
  "  addi a2, a2, -1\n"
  "  bnez a2, ra_fma_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

// One value at the start of each line
#define LINE_VALUE(i) (0.5 + 0.25 * (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)
#define LINES_16(i) LINES_4(i), LINES_4(i + 4), LINES_4(i + 8), LINES_4(i + 12)
#define LINES_64(i) LINES_16(i), LINES_16(i + 16), LINES_16(i + 32), LINES_16(i + 48)

static const double values[LINES * 8] __attribute__((aligned(4096))) = {
  LINES_64(0), LINES_64(64), LINES_64(128), LINES_64(192)
};

static double fma_loop(const double *address, uint64_t count, double sum)
{
  register uint64_t a0 asm("a0") = (uint64_t)address;
  register uint64_t a2 asm("a2") = count;
  register double fa0 asm("fa0") = sum;
  register double fa1 asm("fa1") = 1.5;
  asm volatile ("call ra_fma_loop" : "+r"(a0), "+r"(a2), "+f"(fa0) : "f"(fa1) : "ra", "ft0", "memory");
  return fa0;
}

int main(void)
{
  native_setup();
  native_setup_runahead(16);

  // The first call runs in guest mode and installs the lookup entry
  double warm = 0.0;
  for (int i = 0; i < 4; i++) {
    warm = fma_loop((const double *)(WARM_BASE + 4096ul * i), 1, warm);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
  double sum = fma_loop(values, LINES, 0.0);
  native_off();

  // 1.5 times the sum of 0.5 + 0.25 i, exact in double
  check(warm == 0.0, 2);
  check(sum == 12432.0, 3);
  return 0;
}
