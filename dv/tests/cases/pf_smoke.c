// Stride prefetcher smoke run: strided sums over lines that left the D-cache,
// with the prefetcher on, then with runahead as well, checked against the
// values written
#include "lib.h"
#include "lod_csr.h"

#define WORDS (80u * 1024u / 8u)
#define QUARTER (4u * 1024u / 8u)

static uint64_t array[WORDS] __attribute__((aligned(4096))) IN_IMAGE;

static uint64_t value(uint64_t index)
{
  return index * 3u + 1u;
}

static uint64_t sum_stride(uint64_t first, uint64_t step)
{
  uint64_t sum = 0;
  for (uint64_t i = first; i < first + QUARTER; i += step) {
    sum += array[i];
  }
  return sum;
}

static uint64_t expected_stride(uint64_t first, uint64_t step)
{
  uint64_t sum = 0;
  for (uint64_t i = first; i < first + QUARTER; i += step) {
    sum += value(i);
  }
  return sum;
}

int main(void)
{
  uint64_t issued;

  check(lod_csr_read(LOD_CSR_DBTPREFETCH) == LOD_DBTPREFETCH_RESET, 2);
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) == 0, 3);

  // Writing the whole array pushes its first 16 KB out of the cache, and each
  // part below reads one page of it
  for (uint64_t i = 0; i < WORDS; i++) {
    array[i] = value(i);
  }

  // Off: nothing is counted
  check(sum_stride(3 * QUARTER, 8) == expected_stride(3 * QUARTER, 8), 4);
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) == 0 && lod_csr_read(LOD_CSR_DBTPFDROPPED) == 0, 5);

  // One line per iteration, four lines ahead
  lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_RESET | LOD_DBTPREFETCH_ENABLE);
  check(sum_stride(0, 8) == expected_stride(0, 8), 6);
  printf_lite("pf_smoke: line stride: %lu issued, %lu dropped, %lu used\n", lod_csr_read(LOD_CSR_DBTPFISSUED),
              lod_csr_read(LOD_CSR_DBTPFDROPPED), lod_csr_read(LOD_CSR_DBTPFUSED));
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) > 0 && lod_csr_read(LOD_CSR_DBTPFUSED) > 0, 7);
  check(lod_csr_read(LOD_CSR_DBTPFUSED) <= lod_csr_read(LOD_CSR_DBTPFISSUED), 8);

  // Counters are writable
  lod_csr_write(LOD_CSR_DBTPFISSUED, 0);
  lod_csr_write(LOD_CSR_DBTPFDROPPED, 0);
  lod_csr_write(LOD_CSR_DBTPFUSED, 0);
  check(lod_csr_read(LOD_CSR_DBTPFUSED) == 0, 9);

  // Doubleword stride with runahead, eight loads per line
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 8);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  check(sum_stride(QUARTER, 1) == expected_stride(QUARTER, 1), 10);
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  printf_lite("pf_smoke: doubleword stride: %lu issued, %lu dropped, %lu used\n",
              lod_csr_read(LOD_CSR_DBTPFISSUED), lod_csr_read(LOD_CSR_DBTPFDROPPED),
              lod_csr_read(LOD_CSR_DBTPFUSED));
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) > 0, 11);

  // After an SFENCE.VMA and turned off again
  __asm__ volatile("sfence.vma" ::: "memory");
  lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_RESET);
  issued = lod_csr_read(LOD_CSR_DBTPFISSUED);
  check(sum_stride(2 * QUARTER, 16) == expected_stride(2 * QUARTER, 16), 12);
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) == issued, 13);
  return 0;
}
