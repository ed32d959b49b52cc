// Prefetches whose refill returns SLVERR, with no demand access joined: nothing
// is installed and nothing is raised, and a later load of each line faults.
// The bench answers lines 8 to 15 of the stream page with SLVERR.
#include "pf_model.h"

#define STREAM 0x81800000ul
#define FIRST_TARGET 11
#define TARGETS 5

int main(void)
{
  enable_bus_interrupt();
  check(lod_csr_read(LOD_CSR_DBTPREFETCH) == LOD_DBTPREFETCH_RESET, 2);
  warm(STREAM, LINE_BYTES, 8);

  // Eight loads over lines 0 to 7, eight lines ahead: requests for lines 11 to 15
  uint64_t issued = prefetch_issued();
  uint64_t dropped = prefetch_dropped();
  prefetch_on(8, 4);
  train(STREAM, LINE_BYTES, 8);
  wait_cycles(4000);
  issued = prefetch_issued() - issued;
  dropped = prefetch_dropped() - dropped;
  printf_lite("pf_model_error_silent: %lu issued, %lu dropped\n", issued, dropped);
  expect_equal("requests counted", issued + dropped, TARGETS, 3);
  check(issued >= 1, 4);
  expect_equal("load faults", load_faults, 0, 5);
  expect_equal("bus-error interrupts", bus_interrupts, 0, 6);
  expect_equal("dbtstatus", lod_csr_read(LOD_CSR_DBTSTATUS), 0, 7);
  expect_equal("mip bit 16", csr_read(mip) & LOD_MIP_BUSERR, 0, 8);

  // Nothing was installed, so each line misses, fails and faults precisely
  prefetch_off();
  for (uint64_t line = FIRST_TARGET; line < FIRST_TARGET + TARGETS; line++) {
    uint64_t address = STREAM + line * LINE_BYTES + 8;
    uint64_t before = load_faults;
    (void)load_word(address);
    expect_equal("fault on a failed prefetch line", load_faults - before, 1, 10);
    expect_equal("fault address", last_tval, address, 11);
  }
  expect_equal("bus-error interrupts", bus_interrupts, 0, 12);
  return first_failure;
}
