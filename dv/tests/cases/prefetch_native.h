// A strided loop translated into a native loop with a commit point each
// iteration, for the prefetch tests in native mode
#ifndef PREFETCH_NATIVE_H
#define PREFETCH_NATIVE_H

#include "prefetch_stream.h"
#include "native.h"

#define PF_WARM_BASE 0x81800000ul

// a0 address, a1 count, a2 stride, a3 sum. The translated routine has a code
// page of its own, which the translated-page bitmap marks, so no guest store
// of the program writes it. The three dependent adds become three bundles
// ahead of the load, so the load of the wrong path after the last iteration
// never reaches E3.
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_pf_loop\n"
  "xlate_pf_loop:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  ld t2, 0(a0)\n"
  "  add a3, a3, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, xlate_pf_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

// The same with some thirty cycles of work ahead of the load, for requests
// that must allocate before the next load arrives
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_pf_slow_loop\n"
  "xlate_pf_slow_loop:\n"
  PF_DELAY
  "  ld t2, 0(a0)\n"
  "  add a3, a3, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, xlate_pf_slow_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static inline uint64_t pf_native_stream_slow(uint64_t address, uint64_t count, int64_t stride)
{
  register uint64_t a0 asm("a0") = address;
  register uint64_t a1 asm("a1") = count;
  register int64_t a2 asm("a2") = stride;
  register uint64_t a3 asm("a3") = 0;
  asm volatile("li t1, 0\n call xlate_pf_slow_loop" : "+r"(a0), "+r"(a1), "+r"(a3) : "r"(a2)
               : "ra", "t1", "t2", "memory");
  return a3;
}

static inline uint64_t pf_native_stream(uint64_t address, uint64_t count, int64_t stride)
{
  register uint64_t a0 asm("a0") = address;
  register uint64_t a1 asm("a1") = count;
  register int64_t a2 asm("a2") = stride;
  register uint64_t a3 asm("a3") = 0;
  asm volatile("li t1, 0\n call xlate_pf_loop" : "+r"(a0), "+r"(a1), "+r"(a3) : "r"(a2)
               : "ra", "t1", "t2", "memory");
  return a3;
}

// One-iteration calls on lines of their own install the lookup entry; the
// first runs in guest mode, and the pauses give the refill time to land
static inline void pf_native_warm(void)
{
  for (int i = 0; i < 4; i++) {
    (void)pf_native_stream(PF_WARM_BASE + 4096ul * i, 1, 64);
    (void)pf_native_stream_slow(PF_WARM_BASE + 4096ul * i + 64, 1, 64);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
}

#endif
