// Probes and bucket helpers of the lookup refill flush tests
#ifndef LOOKUP_QUEUE_FLUSH_H
#define LOOKUP_QUEUE_FLUSH_H

#include "lib.h"
#include "native.h"
#include "lod_csr.h"

#define PROBES          8
#define PROBE_SECOND    0x80380a00ul
#define FIRMWARE_VECTOR 0x80380c00ul
#define PROBE_CALLS     2000

// Eight guest probes that answer 1. The probes of each group sit 2 KB apart,
// so the four share one hash bucket and one TLC set. Their translations answer
// 2, and the second translation, which no bucket names at first, answers 3.
uint64_t flush_probe_a0(void);
uint64_t flush_probe_a1(void);
uint64_t flush_probe_a2(void);
uint64_t flush_probe_a3(void);
uint64_t flush_probe_b0(void);
uint64_t flush_probe_b1(void);
uint64_t flush_probe_b2(void);
uint64_t flush_probe_b3(void);

#define FLUSH_PROBE_PAIR(k) \
  ".balign 2048\n" \
  ".globl flush_probe_a" #k "\n" \
  "flush_probe_a" #k ":\n" \
  "  li a0, 1\n" \
  "  ret\n" \
  ".balign 16\n" \
  ".globl flush_probe_b" #k "\n" \
  "flush_probe_b" #k ":\n" \
  "  li a0, 1\n" \
  "  ret\n"

asm(".text\n" FLUSH_PROBE_PAIR(0) FLUSH_PROBE_PAIR(1) FLUSH_PROBE_PAIR(2) FLUSH_PROBE_PAIR(3));

typedef uint64_t (*probe_fn)(void);

// In the order of the routines in lookup_queue_flush.nat, which is the order
// of their entries in a shared bucket
static probe_fn const probes[PROBES] = {
  flush_probe_a0, flush_probe_a1, flush_probe_a2, flush_probe_a3,
  flush_probe_b0, flush_probe_b1, flush_probe_b2, flush_probe_b3,
};

static uint64_t bucket_of(uint64_t va)
{
  uint64_t fold = ((va >> 1) & 0xffff) ^ ((va >> 17) & 0xffff) ^ ((va >> 33) & 0x7f);
  return NATIVE_HASH_BASE + (fold & ((1u << NATIVE_HASH_SIZE) - 1)) * 64;
}

// Address of word 1 of a probe's bucket entry
static uint64_t entry_word1(int probe)
{
  uint64_t bucket = bucket_of((uint64_t)probes[probe]);
  int place = 0;
  for (int before = 0; before < probe; before++) {
    place += bucket_of((uint64_t)probes[before]) == bucket;
  }
  return bucket + 16 * place + 8;
}

static uint64_t word1_for(int probe, uint64_t native)
{
  return (native >> 4) | (((uint64_t)probes[probe] >> 12) << 36);
}

// Calls every probe once, back to back, so that each lookup misses while the
// reads before it are still out
static uint64_t __attribute__((noinline)) call_all(void)
{
  uint64_t answers = 0;
  for (int probe = 0; probe < PROBES; probe++) {
    answers = answers * 4 + probes[probe]();
  }
  return answers;
}

// After the switch a probe answers 1 until its entry arrives and 3 from then
// on. An answer of 2 means that a fill from before the flush was installed.
static void expect_second(int code)
{
  for (int probe = 0; probe < PROBES; probe++) {
    int calls = 0;
    uint64_t seen;
    do {
      seen = probes[probe]();
      check(seen == 1 || seen == 3, code + 2 * probe);
      calls++;
    } while (seen != 3 && calls < PROBE_CALLS);
    check(seen == 3, code + 2 * probe + 1);
  }
}

#endif
