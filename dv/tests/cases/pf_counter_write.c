// Writes of the prefetch counters (design review row 27). A write sets the
// counter, and the events of its cycle and later are added to it. The first
// part writes all three with the prefetcher off and runs a stream on top of
// the written values, which must come out exact. The second writes
// dbtpfdropped in the middle of a stream with MSHRLIMIT 0, where nothing is
// issued. Every request made after the write is dropped on top of the
// written value, and so is each request still waiting then (at most four in
// the queue and two in each of T1 to T3), so the count lies between those
// bounds. The cycle that a write loses cannot be aimed at from a program.
#include "prefetch_stream.h"

#define LOADS 64
#define WRITE_AT 32

// a0 address, a1 count, a2 stride, a3 the count left at which a4 is written
// into dbtpfdropped before the load; returns the sum in a0
asm(
  "  .text\n"
  "  .globl pf_stream_write\n"
  "pf_stream_write:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  bne a1, a3, 2f\n"
  "  csrw 0x7cf, a4\n"
  "2:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  ld t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

uint64_t pf_stream_write(uint64_t address, uint64_t count, int64_t stride, uint64_t write_at,
                         uint64_t value);

int main(void)
{
  struct prefetch_expect expect;
  struct prefetch_entry entry = {0, 0, 0, 0};
  uint64_t data = (uint64_t)pf_data;
  uint64_t after = 0;
  int leaves;

  // Written with the prefetcher off, read back, then counted on
  lod_csr_write(LOD_CSR_DBTPREFETCH, PREFETCH_CONTROL(4, 4) & ~LOD_DBTPREFETCH_ENABLE);
  lod_csr_write(LOD_CSR_DBTPFISSUED, 1000);
  lod_csr_write(LOD_CSR_DBTPFDROPPED, 2000);
  lod_csr_write(LOD_CSR_DBTPFUSED, 0x1ffffffffull);
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) == 1000, 2);
  check(lod_csr_read(LOD_CSR_DBTPFDROPPED) == 2000, 3);
  check(lod_csr_read(LOD_CSR_DBTPFUSED) == 0xffffffffull, 4);
  lod_csr_write(LOD_CSR_DBTPFUSED, 3000);
  prefetch_expect_stream(&expect, data, 64, LOADS, 4);
  lod_csr_set(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_ENABLE);
  (void)pf_stream(data, LOADS, 64);
  lod_csr_clear(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_ENABLE);
  {
    uint64_t issued = lod_csr_read(LOD_CSR_DBTPFISSUED);
    uint64_t dropped = lod_csr_read(LOD_CSR_DBTPFDROPPED);
    uint64_t used = lod_csr_read(LOD_CSR_DBTPFUSED);
    printf_lite("pf_counter_write: issued %lu dropped %lu used %lu\n", issued, dropped, used);
    check(issued + dropped == 3000 + expect.requests, 5);
    check(dropped >= 2000 + expect.dropped_at_least && issued >= 1000, 6);
    check(used - 3000 == issued - 1000, 7);
  }

  // Written in mid-stream with the queue full; the requests after the write
  // come from the loads after it
  for (uint64_t i = 0; i < LOADS; i++) {
    if (prefetch_train(&entry, data + 4096 + 64 * i, 4, &leaves) && i >= LOADS - WRITE_AT) {
      after++;
    }
  }
  prefetch_on(PREFETCH_CONTROL(4, 0));
  (void)pf_stream_write(data + 4096, LOADS, 64, WRITE_AT, 5000);
  lod_csr_clear(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_ENABLE);
  {
    uint64_t issued = lod_csr_read(LOD_CSR_DBTPFISSUED);
    uint64_t dropped = lod_csr_read(LOD_CSR_DBTPFDROPPED);
    printf_lite("pf_counter_write: issued %lu dropped %lu, %lu requests after the write\n", issued,
                dropped, after);
    check(issued == 0, 8);
    check(dropped >= 5000 + after && dropped <= 5000 + after + 4 + 6, 9);
  }
  return 0;
}
