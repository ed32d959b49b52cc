// Six strided streams and a bundle of two missing loads per iteration, for
// the MSHR share of prefetches (design review row 23). The including file
// sets PF_PAIR_LOOP, the name of the loop routine, and PF_PAIR_SECTION, its
// section, and PF_PAIR_LIMIT, the MSHRLIMIT of the run.
#ifndef PREFETCH_PAIRS_H
#define PREFETCH_PAIRS_H

#define PF_DATA_PAGES 10
#include "prefetch_stream.h"

// First pair line, for the bench's pair range
asm("  .globl pf_pairs_begin\n  .set pf_pairs_begin, pf_data + 8 * 4096\n");

#define PF_STREAMS      6
#define PF_ITERATIONS   64
#define PF_STREAM_STEP  512
#define PF_DISTANCE     2

// Eight dependent adds, eight bundles without an access, in which the queue
// checks and allocates the request of the load before them. Six requests in
// a row would find the four places of the queue taken.
#define PF_PAIR_GAP \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n"

// a0 stream base, a1 count, a2 and a7 the first pair lines of pages 8 and 9,
// t0 and t1 cleared by the caller, which keeps the loop head at the entry.
// The streams are six loads 64 bytes apart, so each iteration makes six
// requests for the lines two iterations on. The pairs alternate between the
// two pages, so their loads never see one stride twice and make no request.
// The dependent adds after each stream load let its request allocate before
// the next one comes and before the pair's two misses reach E3, and the move
// before the pair keeps it in one bundle.
asm(
  "  .section " PF_PAIR_SECTION ", \"ax\"\n"
  "  .balign 4096\n"
  "  .globl " PF_PAIR_LOOP "\n"
  PF_PAIR_LOOP ":\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  ld t2, 0(a0)\n"
  PF_PAIR_GAP
  "  ld t3, 64(a0)\n"
  PF_PAIR_GAP
  "  ld t4, 128(a0)\n"
  PF_PAIR_GAP
  "  ld t5, 192(a0)\n"
  PF_PAIR_GAP
  "  ld t6, 256(a0)\n"
  PF_PAIR_GAP
  "  ld a4, 320(a0)\n"
  PF_PAIR_GAP
  PF_PAIR_GAP
  "  mv a3, a2\n"
  "  ld a5, 0(a3)\n"
  "  ld a6, 64(a3)\n"
  "  mv a2, a7\n"
  "  addi a7, a3, 128\n"
  "  add t0, t0, t2\n"
  "  add t0, t0, t3\n"
  "  add t0, t0, t4\n"
  "  add t0, t0, t5\n"
  "  add t0, t0, t6\n"
  "  add t0, t0, a4\n"
  "  add t0, t0, a5\n"
  "  add t0, t0, a6\n"
  "  addi a0, a0, 512\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, " PF_PAIR_LOOP "\n"
  "  mv a0, t0\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static inline uint64_t pf_pairs_run(uint64_t streams, uint64_t pairs, uint64_t count)
{
  register uint64_t a0 asm("a0") = streams;
  register uint64_t a1 asm("a1") = count;
  register uint64_t a2 asm("a2") = pairs;
  register uint64_t a7 asm("a7") = pairs + 4096;
  asm volatile("li t0, 0\n li t1, 0\n call " PF_PAIR_LOOP
               : "+r"(a0), "+r"(a1), "+r"(a2), "+r"(a7)
               :
               : "ra", "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a3", "a4", "a5", "a6", "memory");
  return a0;
}

// Requests of the six streams and of the two pair loads by the training rule
static inline void pf_pairs_expect(struct prefetch_expect *expect, uint64_t streams, uint64_t pairs)
{
  struct prefetch_expect part;
  struct prefetch_entry first = {0, 0, 0, 0};
  struct prefetch_entry second = {0, 0, 0, 0};
  int leaves;

  expect->requests = 0;
  expect->dropped_at_least = 0;
  for (int k = 0; k < PF_STREAMS; k++) {
    prefetch_expect_stream(&part, streams + 64 * k, PF_STREAM_STEP, PF_ITERATIONS, PF_DISTANCE);
    expect->requests += part.requests;
    expect->dropped_at_least += part.dropped_at_least;
  }
  for (int i = 0; i < PF_ITERATIONS; i++) {
    uint64_t line = pairs + (i & 1) * 4096 + (i >> 1) * 128;
    expect->requests += prefetch_train(&first, line, PF_DISTANCE, &leaves);
    expect->dropped_at_least += leaves;
    expect->requests += prefetch_train(&second, line + 64, PF_DISTANCE, &leaves);
    expect->dropped_at_least += leaves;
  }
  expect->issued_at_most = expect->requests - expect->dropped_at_least;
  expect->used_equals_issued = 1;
  expect->used_at_least = 1;
}

int main(void)
{
  struct prefetch_expect expect;
  uint64_t streams = (uint64_t)pf_data;
  uint64_t pairs = streams + 8 * 4096;
  uint64_t sum;

#ifdef PF_PAIR_NATIVE
  native_setup();
  for (int i = 0; i < 4; i++) {
    (void)pf_pairs_run(PF_WARM_BASE + 8192ul * i, PF_WARM_BASE + 0x10000ul + 8192ul * i, 1);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
#endif
  pf_pairs_expect(&expect, streams, pairs);
  prefetch_on(PREFETCH_CONTROL(PF_DISTANCE, PF_PAIR_LIMIT));
  sum = pf_pairs_run(streams, pairs, PF_ITERATIONS);
#ifdef PF_PAIR_NATIVE
  prefetch_check(0, 10);
  native_off();
#else
  prefetch_check(&expect, 10);
#endif
  printf_lite("pf_mshr_cap: %lu requests, sum %lx\n", expect.requests, sum);
  return 0;
}

#endif
