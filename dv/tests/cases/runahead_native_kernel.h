// Strided sum over lines that all miss, translated into a native loop with a
// commit point each iteration; the stride comes from the including file
#ifndef RUNAHEAD_NATIVE_KERNEL_H
#define RUNAHEAD_NATIVE_KERNEL_H

#include "lib.h"
#include "native.h"
#ifdef PREFETCH
#include "prefetch.h"
#endif

#define ARRAY_BASE 0x81000000ul
#define WARM_BASE  0x81800000ul

// a0 address, a1 count, a2 sum, a3 stride; returns the sum in a2
// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_stride_loop\n"
  "xlate_stride_loop:\n"
  "  ld t0, 0(a0)\n"
  "  add a2, a2, t0\n"
  "  add a0, a0, a3\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, xlate_stride_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static uint64_t stride_sum(uint64_t address, uint64_t count)
{
  register uint64_t a0 asm("a0") = address;
  register uint64_t a1 asm("a1") = count;
  register uint64_t a2 asm("a2") = 0;
  register uint64_t a3 asm("a3") = STRIDE;
  asm volatile ("call xlate_stride_loop" : "+r"(a0), "+r"(a1), "+r"(a2) : "r"(a3) : "ra", "t0", "memory");
  return a2;
}

int main(void)
{
  native_setup();
  csr_write(0x7c3, 16);
  csr_set(0x7c0, 4);
#ifdef PREFETCH
  prefetch_on(PREFETCH_DEFAULT);
#endif

  // One-iteration calls install the lookup entry; the first runs in guest
  // mode, and the pauses give the one-bucket refill time to land
  uint64_t sum = 0;
  for (int i = 0; i < 4; i++) {
    sum += stride_sum(WARM_BASE + 4096ul * i, 1);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
  sum += stride_sum(ARRAY_BASE, 256);
  native_off();
  check(sum == 0, 2);
  return 0;
}

#endif
