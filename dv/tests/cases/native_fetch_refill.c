// Lookup refills in guest mode. Every redirect target misses the lookup cache,
// and its hash bucket holds no entry for it, so the refill installs negative
// entries and the guest code runs on unchanged. The loop is run once with the
// lookup off and once with it on, and both results must agree. Spike has no
// DBT CSRs, so the program checks itself.
#include "lib.h"
#include "lod_csr.h"

#define TC_BASE    0x80600000ul
#define TC_MASK    0xffffff0000ul
#define HASH_BASE  (TC_BASE + 0x1000)
#define HASH_LOG2  4
#define BUCKETS    (1u << HASH_LOG2)

typedef uint64_t (*step_fn)(uint64_t, uint64_t);

static uint64_t __attribute__((noinline)) step_add(uint64_t value, uint64_t i)
{
  return value * 3 + i;
}

static uint64_t __attribute__((noinline)) step_xor(uint64_t value, uint64_t i)
{
  return (value ^ (i << 7)) + 0x9e37;
}

static uint64_t __attribute__((noinline)) step_rotate(uint64_t value, uint64_t i)
{
  return ((value << 13) | (value >> 51)) - i;
}

static volatile step_fn steps[3] = { step_add, step_xor, step_rotate };

static uint64_t __attribute__((noinline)) run(int rounds)
{
  uint64_t value = 1;
  for (int i = 0; i < rounds; i++) {
    value = steps[i % 3](value, (uint64_t)i);
    if (value & 1) {
      value += 5;
    }
  }
  return value;
}

// Entry word 0 of a valid entry for another address, so every compare misses
static uint64_t foreign_entry(uint64_t address)
{
  return 1u | (3u << 1) | (((address ^ 0x40000ul) >> 1) << 3);
}

int main(void)
{
  volatile uint64_t *table = (volatile uint64_t *)HASH_BASE;

  // The table is written before the range is set, because guest stores may
  // not write the translation cache range, and FENCE.I writes it back to
  // memory, where the refill reads it.
  for (unsigned i = 0; i < BUCKETS * 8; i++) {
    table[i] = 0;
  }
  for (unsigned i = 0; i < BUCKETS; i++) {
    table[i * 8] = foreign_entry((uint64_t)step_add);
    table[i * 8 + 1] = 0x123456789abcdef0ull;
  }
  asm volatile ("fence.i" ::: "memory");

  uint64_t expected = run(300);

  csr_write(LOD_CSR_DBTTCBASE, TC_BASE);
  csr_write(LOD_CSR_DBTTCMASK, TC_MASK);
  csr_write(LOD_CSR_DBTHASHBASE, HASH_BASE);
  csr_write(LOD_CSR_DBTHASHSIZE, HASH_LOG2);
  csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE | LOD_DBTCTRL_LOOKUP);

  uint64_t seen = run(300);
  uint64_t again = run(300);

  csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST);
  check(seen == expected, 2);
  check(again == expected, 3);
  check((csr_read(LOD_CSR_DBTSTATUS) & LOD_DBTSTATUS_LOOKUPERR) == 0, 4);
  return 0;
}
