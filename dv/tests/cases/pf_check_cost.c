// Tag checks against loads held by store drains
#include "lib.h"
#include "lod_csr.h"

#define ITERATIONS 40
#define RUNS       2

static uint64_t data[512] __attribute__((aligned(4096)));
static uint64_t scratch[8] __attribute__((aligned(64)));

// a0 address, a1 count, a2 scratch line; returns the sum in a0. Each of the
// sixteen loads reads its own line, one line further on each iteration, so the
// block keeps the request queue full. The four stores drain while the block
// runs and take the array ports from loads entering E2, which then hold to
// read again. Such a hold is no refill wait, so no check may take the port,
// and with every request naming a cached line the block must take as many
// cycles with the prefetcher on as off.
asm(
  "  .text\n"
  "  .globl pf_cost_loop\n"
  "pf_cost_loop:\n"
  "  li t0, 0\n"
  "1:\n"
  "  sd t0, 0(a2)\n"
  "  sd t0, 8(a2)\n"
  "  sd t0, 16(a2)\n"
  "  sd t0, 24(a2)\n"
  "  ld a3, 0(a0)\n"
  "  ld a4, 64(a0)\n"
  "  ld a5, 128(a0)\n"
  "  ld a6, 192(a0)\n"
  "  ld a7, 256(a0)\n"
  "  ld t2, 320(a0)\n"
  "  ld t3, 384(a0)\n"
  "  ld t5, 448(a0)\n"
  "  ld t6, 512(a0)\n"
  "  ld s2, 576(a0)\n"
  "  ld s3, 640(a0)\n"
  "  ld s4, 704(a0)\n"
  "  ld s5, 768(a0)\n"
  "  ld s6, 832(a0)\n"
  "  ld s7, 896(a0)\n"
  "  ld s8, 960(a0)\n"
  "  add a3, a3, a4\n"
  "  add a5, a5, a6\n"
  "  add a7, a7, t2\n"
  "  add t3, t3, t5\n"
  "  add t6, t6, s2\n"
  "  add s3, s3, s4\n"
  "  add s5, s5, s6\n"
  "  add s7, s7, s8\n"
  "  add a3, a3, a5\n"
  "  add a7, a7, t3\n"
  "  add t6, t6, s3\n"
  "  add s5, s5, s7\n"
  "  add a3, a3, a7\n"
  "  add t6, t6, s5\n"
  "  add t0, t0, a3\n"
  "  add t0, t0, t6\n"
  "  addi a0, a0, 64\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

static uint64_t cost_run(uint64_t *cycles)
{
  register uint64_t a0 asm("a0") = (uint64_t)data;
  register uint64_t a1 asm("a1") = ITERATIONS;
  register uint64_t a2 asm("a2") = (uint64_t)scratch;
  uint64_t start, end;

  asm volatile("rdcycle %0" : "=r"(start));
  asm volatile("call pf_cost_loop"
               : "+r"(a0), "+r"(a1), "+r"(a2)
               :
               : "ra", "t0", "t2", "t3", "t5", "t6", "a3", "a4", "a5", "a6", "a7", "s2", "s3",
                 "s4", "s5", "s6", "s7", "s8", "memory");
  asm volatile("rdcycle %0" : "=r"(end));
  *cycles = end - start;
  return a0;
}

static uint64_t expected_sum(void)
{
  uint64_t sum = 0;
  for (uint64_t i = 0; i < ITERATIONS; i++) {
    for (uint64_t k = 0; k < 16; k++) {
      sum += data[8 * (i + k)];
    }
  }
  return sum;
}

int main(void)
{
  uint64_t off[RUNS], on[RUNS];
  uint64_t sum, issued, dropped;

  for (uint64_t i = 0; i < 512; i++) {
    data[i] = i * 0x9e3779b97f4a7c15ull + 7;
  }
  sum = expected_sum();

  // Off, the first run warming the code and every line
  for (int run = 0; run < RUNS; run++) {
    lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_RESET);
    check(cost_run(&off[run]) == sum, 2);
  }

  // On, every request for a cached line of the page
  for (int run = 0; run < RUNS; run++) {
    lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_RESET | LOD_DBTPREFETCH_ENABLE);
    check(cost_run(&on[run]) == sum, 3);
  }
  lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_RESET);

  issued = lod_csr_read(LOD_CSR_DBTPFISSUED);
  dropped = lod_csr_read(LOD_CSR_DBTPFDROPPED);
  printf_lite("pf_check_cost: off %lu %lu cycles, on %lu %lu cycles, %lu issued, %lu dropped\n",
              off[0], off[1], on[0], on[1], issued, dropped);
  check(issued == 0 && dropped > 0, 4);
  for (int run = 0; run < RUNS; run++) {
    check(on[run] == off[RUNS - 1], 5 + run);
  }
  return 0;
}
