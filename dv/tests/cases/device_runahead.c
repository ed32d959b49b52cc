// Device counter reads beside missing loads with runahead on
#include "lib.h"
#include "lod_csr.h"

#define MISS_BASE 0x81000000ul
#define MISS_STEP (4096ul + 64)
#define ROUNDS 12

static uint64_t miss_index;

static int first_failure;

// A wrong count is reported and the count taken from the register, so every
// case is seen before the program ends
static uint64_t expect(uint64_t seen, uint64_t wanted, int code)
{
  if (seen != wanted) {
    printf_lite("device_runahead: case %d read %lu, expected %lu\n", code, seen, wanted);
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

int main(void)
{
  uint64_t expected;
  uint64_t device;
  uint64_t memory;
  uint64_t reads = 0;

  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 4);
  check(lod_csr_read(LOD_CSR_DBTCTRL) == (LOD_DBTCTRL_GUEST | LOD_DBTCTRL_RUNAHEAD), 2);

  expected = dev_read(DEV_COUNTER) + 1;
  for (int round = 0; round < ROUNDS; round++) {
    // device read in LS0, missing load in LS1
    asm volatile ("ld %0, 0(%2)\n  ld %1, 0(%3)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss()) : "memory");
    expected = expect(device, expected, 10);
    reads++;

    // missing load in LS0, device read in LS1
    asm volatile ("ld %1, 0(%3)\n  ld %0, 0(%2)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss()) : "memory");
    expected = expect(device, expected, 11);
    reads++;

    // device read one and two bundles behind the miss
    asm volatile ("ld %1, 0(%3)\n  addi %1, %1, 1\n  ld %0, 0(%2)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss()) : "memory");
    expected = expect(device, expected, 12);
    reads++;
    asm volatile ("ld %1, 0(%3)\n  addi %1, %1, 1\n  addi t0, zero, 2\n  addi t1, zero, 3\n"
                  "  ld %0, 0(%2)\n  add %1, %1, %0\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss())
                  : "t0", "t1", "memory");
    expected = expect(device, expected, 13);
    reads++;

    // a device read whose result feeds the address of a missing load
    asm volatile ("ld %0, 0(%2)\n  andi t0, %0, 0\n  add t0, t0, %3\n  ld %1, 0(t0)\n"
                  : "=&r"(device), "=&r"(memory) : "r"(DEV_COUNTER), "r"(next_miss())
                  : "t0", "memory");
    expected = expect(device, expected, 14);
    reads++;

    // two device reads in one bundle behind a miss
    uint64_t second;
    asm volatile ("ld %1, 0(%4)\n  ld %0, 0(%3)\n  ld %2, 0(%3)\n"
                  : "=&r"(device), "=&r"(memory), "=&r"(second)
                  : "r"(DEV_COUNTER), "r"(next_miss()) : "memory");
    expected = expect(device, expected, 15);
    expected = expect(second, expected, 16);
    reads += 2;
  }

  // No read of the register was repeated or lost
  expect(dev_read(DEV_COUNTER), expected, 20);
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  printf_lite("device_runahead: %lu device reads\n", reads);
  return first_failure;
}
