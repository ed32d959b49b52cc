// Hash bucket reads that end in an error response: nothing is installed,
// dbtstatus.LOOKUPERR is set without an interrupt, fetch goes on in guest
// mode, and writing 0 clears the bit. The bench answers every read of the
// table with SLVERR (see the test's arguments).
#include "lib.h"
#include "lod_csr.h"

#define HASH_BASE  0x80700000ul
#define HASH_LOG2  4

typedef uint64_t (*step_fn)(uint64_t, uint64_t);

static uint64_t __attribute__((noinline)) step_add(uint64_t value, uint64_t i)
{
  return value * 5 + i;
}

static uint64_t __attribute__((noinline)) step_sub(uint64_t value, uint64_t i)
{
  return (value >> 3) - i;
}

static volatile step_fn steps[2] = { step_add, step_sub };

static uint64_t __attribute__((noinline)) run(int rounds)
{
  uint64_t value = 7;
  for (int i = 0; i < rounds; i++) {
    value = steps[i & 1](value, (uint64_t)i);
  }
  return value;
}

int main(void)
{
  uint64_t expected = run(100);
  check(csr_read(LOD_CSR_DBTSTATUS) == 0, 2);

  csr_write(LOD_CSR_DBTHASHBASE, HASH_BASE);
  csr_write(LOD_CSR_DBTHASHSIZE, HASH_LOG2);
  csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE | LOD_DBTCTRL_LOOKUP);
  uint64_t seen = run(100);
  uint64_t status = csr_read(LOD_CSR_DBTSTATUS);
  uint64_t pending = csr_read(mip);
  csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST);

  check(seen == expected, 3);
  check(status == LOD_DBTSTATUS_LOOKUPERR, 4);
  check((pending & LOD_MIP_BUSERR) == 0, 5);
  csr_write(LOD_CSR_DBTSTATUS, 0);
  check(csr_read(LOD_CSR_DBTSTATUS) == 0, 6);
  return 0;
}
