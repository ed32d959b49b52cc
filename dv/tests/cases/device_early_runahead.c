// Device counter reads beside missing loads, each behind a FENCE, with runahead on
#include "lib.h"
#include "lod_csr.h"

#define MISS_BASE 0x81000000ul
#define MISS_STEP (4096ul + 64)
#define ROUNDS 16

static uint64_t miss_index;
static int first_failure;

static uint64_t expect(uint64_t seen, uint64_t wanted, int code)
{
  if (seen != wanted) {
    printf_lite("device_early_runahead: case %d read %lu, expected %lu\n", code, seen, wanted);
    if (!first_failure) {
      first_failure = code;
    }
  }
  return seen + 1;
}

static uint64_t next_miss(void)
{
  return MISS_BASE + (miss_index++) * MISS_STEP;
}

// The FENCE retires with a flush, so the pair after it reaches E4 with
// nothing ahead of it, and the device read can go out before W. The missing
// load beside it then holds W long enough for the miss timer.
int main(void)
{
  uint64_t expected;
  uint64_t device;
  uint64_t memory;
  uint64_t reads = 0;

  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 2);
  uint64_t entries_before = dev_read(DEV_RUNAHEAD_COUNT);

  expected = dev_read(DEV_COUNTER) + 1;
  for (int round = 0; round < ROUNDS; round++) {
    // device read in LS0, missing load in LS1
    asm volatile ("fence\n  ld %0, 0(%2)\n  ld %1, 0(%3)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss()) : "memory");
    expected = expect(device, expected, 10);
    reads++;

    // missing load in LS0, device read in LS1
    asm volatile ("fence\n  ld %1, 0(%3)\n  ld %0, 0(%2)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss()) : "memory");
    expected = expect(device, expected, 11);
    reads++;

    // device read alone, then a missing load in the next bundle
    asm volatile ("fence\n  ld %0, 0(%2)\n  addi t0, %0, 1\n  ld %1, 0(%3)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss()) : "t0", "memory");
    expected = expect(device, expected, 12);
    reads++;
  }

  expect(dev_read(DEV_COUNTER), expected, 20);
  uint64_t entries = dev_read(DEV_RUNAHEAD_COUNT) - entries_before;
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  printf_lite("device_early_runahead: %lu device reads, %lu runahead entries\n", reads, entries);
  // The missing loads that come first must still start runahead
  check(entries != 0, 3);
  return first_failure;
}
