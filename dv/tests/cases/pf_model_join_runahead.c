// Design-review row 22 in runahead: a runahead load joins a prefetch's MSHR
// whose refill returns SLVERR. The load returns invalid and nothing is raised;
// after the exit the same load misses again and faults precisely, once. The
// bench answers line 7 of the stream page with SLVERR.
#include "pf_model.h"

#define STREAM 0x81830000ul
#define TARGET (STREAM + 7 * LINE_BYTES)
#define TRIGGER_BASE 0x81840000ul
#define TRIGGER_STEP (PAGE_BYTES + LINE_BYTES)
#define ROUNDS 4

int main(void)
{
  enable_bus_interrupt();
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 16);
  warm(STREAM, LINE_BYTES, 4);
  uint64_t episodes = dev_read(DEV_RUNAHEAD_COUNT);

  for (int round = 0; round < ROUNDS; round++) {
    prefetch_restart(4, 4);
    uint64_t faults = load_faults;
    uint64_t trigger = TRIGGER_BASE + round * TRIGGER_STEP;
    uint64_t target = TARGET + 8 * round;
    uint64_t value;
    train(STREAM, LINE_BYTES, 4);
    wait_cycles(40);

    // The trigger misses; the chain keeps the target load out of the pipeline
    // until runahead has started, so the target joins as a runahead load
    asm volatile (
      "  ld %[value], 0(%[trigger])\n"
      "  addi t0, zero, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  addi t0, t0, 1\n"
      "  ld %[value], 0(%[target])\n"
      : [value] "=&r"(value)
      : [trigger] "r"(trigger), [target] "r"(target)
      : "t0", "memory");
    expect_equal("load faults", load_faults - faults, 1, 10 + round);
    expect_equal("fault address", last_tval, target, 20 + round);
  }

  prefetch_off();
  expect_equal("bus-error interrupts", bus_interrupts, 0, 30);
  expect_equal("dbtstatus", lod_csr_read(LOD_CSR_DBTSTATUS), 0, 31);
  episodes = dev_read(DEV_RUNAHEAD_COUNT) - episodes;
  printf_lite("pf_model_join_runahead: %lu runahead episodes, %lu faults\n", episodes, load_faults);
  check(episodes >= ROUNDS, 32);
  return first_failure;
}
