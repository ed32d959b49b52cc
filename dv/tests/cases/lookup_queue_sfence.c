// An SFENCE.VMA while the lookup refill queue is full of bucket reads. The
// probes are called back to back so that their misses fill the queue. The
// program then turns the translation cache range off, points every probe
// entry at the second translation, writes the lines back with FENCE.I, turns
// the range on again and executes SFENCE.VMA. The memory takes read data at
// the AR handshake and returns it long after the SFENCE.VMA, and nothing
// invalidates the TLC afterwards, so a read that were kept would install the
// first translation for good, and a probe would answer 2.
#include "lookup_queue_flush.h"

static uint64_t word1_address[PROBES];
static uint64_t word1_value[PROBES];

// Fetch must not reach a probe call before FENCE.I has written the buckets
// back, or a new lookup could read them as they were. The straight-line code
// behind FENCE.I is longer than the fetch queue holds.
static void __attribute__((noinline)) rewrite(void)
{
  csr_write(LOD_CSR_DBTTCMASK, 0);
  for (int probe = 0; probe < PROBES; probe++) {
    *(volatile uint64_t *)word1_address[probe] = word1_value[probe];
  }
  asm volatile ("fence.i\n"
                ".rept 96\n"
                "nop\n"
                ".endr" ::: "memory");
  csr_write(LOD_CSR_DBTTCMASK, NATIVE_TC_MASK);
  asm volatile ("sfence.vma" ::: "memory");
}

int main(void)
{
  // A dry run with the lookup off and the entries unchanged caches the code,
  // the tables, the stack and the bucket lines
  for (int probe = 0; probe < PROBES; probe++) {
    word1_address[probe] = entry_word1(probe);
    word1_value[probe] = word1_for(probe, 0x80380000ul + 0x40ul * probe);
  }
  check(call_all() == 0x5555, 2);
  rewrite();
  for (int probe = 0; probe < PROBES; probe++) {
    word1_value[probe] = word1_for(probe, PROBE_SECOND);
  }

  native_setup();
  uint64_t answers = call_all();
  rewrite();
  check(answers == 0x5555, 3);

  expect_second(10);
  native_off();
  check((csr_read(LOD_CSR_DBTSTATUS) & LOD_DBTSTATUS_LOOKUPERR) == 0, 4);
  return 0;
}
