// Strided sum over lines that all miss, for the prefetch figure; the build sets
// PREFETCH and RUNAHEAD to 0 or 1
#include "lib.h"
#include "lod_csr.h"
#if PREFETCH
#include "prefetch.h"
#endif

#define ARRAY_BASE 0x81000000ul
#define COUNT 512
#define STRIDE 64

int main(void)
{
#if RUNAHEAD
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 16);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
#endif
#if PREFETCH
  prefetch_on(PREFETCH_DEFAULT);
#endif

  register uint64_t address asm("a0") = ARRAY_BASE;
  register uint64_t count asm("a1") = COUNT;
  register uint64_t sum asm("a2") = 0;
  register uint64_t stride asm("a3") = STRIDE;

  // The three dependent adds keep the loop's load two bundles behind its
  // branch, so the load of the wrong path after the last iteration never
  // reaches E3
  asm volatile(
    "  .globl window_begin\n"
    "window_begin:\n"
    "  nop\n"
    "1:\n"
    "  addi t1, t1, 1\n"
    "  addi t1, t1, 1\n"
    "  addi t1, t1, 1\n"
    "  ld t0, 0(a0)\n"
    "  add a2, a2, t0\n"
    "  add a0, a0, a3\n"
    "  addi a1, a1, -1\n"
    "  bnez a1, 1b\n"
    "  .globl window_end\n"
    "window_end:\n"
    "  nop\n"
    : "+r"(address), "+r"(count), "+r"(sum)
    : "r"(stride)
    : "t0", "t1", "memory");
  uint64_t total = sum;

  printf_lite("kernel: %d iterations at a stride of %d bytes\n", COUNT, STRIDE);
#if PREFETCH
  prefetch_check(0, 0);
#endif
  check(total == 0, 2);
  return 0;
}
