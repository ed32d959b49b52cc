// Design-review row 22 in guest mode: a demand access joins a prefetch's MSHR
// whose refill then returns SLVERR, and gets the demand outcome. The bench
// answers lines 7 and 8 of the stream page with SLVERR.
#include "pf_model.h"

#define STREAM 0x81810000ul
#define LOAD_TARGET (STREAM + 7 * LINE_BYTES)
#define STORE_TARGET (STREAM + 8 * LINE_BYTES)
#define ROUNDS 4
#define SWEEP_FIRST 240
#define SWEEP_LENGTH 120

int main(void)
{
  enable_bus_interrupt();
  warm(STREAM, LINE_BYTES, 4);
  warm(STREAM + 12 * LINE_BYTES, LINE_BYTES, 4);

  // A load joins: lines 0 to 3 up, request for line 7, then a load of line 7
  // while the refill is on its way. The load takes a precise access fault,
  // and the merge counts as a use.
  for (int round = 0; round < ROUNDS; round++) {
    prefetch_restart(4, 4);
    uint64_t used = prefetch_used();
    uint64_t faults = load_faults;
    train(STREAM, LINE_BYTES, 4);
    wait_cycles(40);
    (void)load_word(LOAD_TARGET + 8 * round);
    expect_equal("load faults", load_faults - faults, 1, 10);
    expect_equal("fault address", last_tval, LOAD_TARGET + 8 * round, 11);
    expect_equal("merges counted", prefetch_used() - used, 1, 12);
  }
  expect_equal("bus-error interrupts after loads", bus_interrupts, 0, 13);

  // A store drain joins: lines 15 down to 12, request for line 8, then a
  // store to line 8. The store is dropped with the bus-error interrupt.
  for (int round = 0; round < ROUNDS; round++) {
    prefetch_restart(4, 4);
    uint64_t interrupts = bus_interrupts;
    train(STREAM + 15 * LINE_BYTES, -(int64_t)LINE_BYTES, 4);
    wait_cycles(40);
    store_word(STORE_TARGET + 8 * round, 0x5ca1ab1e00000000ul + round);
    asm volatile ("fence" ::: "memory");
    for (int i = 0; i < 20000 && bus_interrupts == interrupts; i++) {
    }
    expect_equal("bus-error interrupts", bus_interrupts - interrupts, 1, 20);
    expect_equal("dbtstatus in the handler", last_status & LOD_DBTSTATUS_BUSERR, LOD_DBTSTATUS_BUSERR, 21);
  }
  expect_equal("load faults after stores", load_faults, ROUNDS, 22);

  // A load of line 7 at every delay across the error response, so that it
  // also merges in the cycle the response frees the MSHR. Whether it joins
  // the prefetch or misses afterwards, it takes exactly one fault.
  for (uint64_t delay = SWEEP_FIRST; delay < SWEEP_FIRST + SWEEP_LENGTH; delay++) {
    prefetch_restart(4, 4);
    uint64_t faults = load_faults;
    train(STREAM, LINE_BYTES, 4);
    wait_cycles(delay);
    (void)load_word(LOAD_TARGET + 16);
    expect_equal("load faults in the sweep", load_faults - faults, 1, 40);
  }

  // Nothing was installed for either line
  prefetch_off();
  uint64_t faults = load_faults;
  (void)load_word(LOAD_TARGET);
  (void)load_word(STORE_TARGET);
  expect_equal("faults on both lines", load_faults - faults, 2, 30);
  printf_lite("pf_model_join_error: %lu load faults, %lu interrupts\n", load_faults, bus_interrupts);
  return first_failure;
}
