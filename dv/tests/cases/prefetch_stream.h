// Data pages in the image and the strided loops of the prefetch tests
#ifndef PREFETCH_STREAM_H
#define PREFETCH_STREAM_H

#include "prefetch.h"

#ifndef PF_DATA_PAGES
#define PF_DATA_PAGES 4
#endif

#define PF_STRING(x) #x
#define PF_EXPAND(x) PF_STRING(x)

// The data pages hold pseudo-random words and sit between two pages that no
// access of the program touches, so a refill there is a prefetch that left
// its page. Nothing reads the data before the test, so every line is cold.
asm(
  "  .section .rodata.pf_data, \"a\"\n"
  "  .balign 4096\n"
  "  .globl pf_guard_low\n"
  "pf_guard_low:\n"
  "  .skip 4095\n"
  "  .globl pf_guard_low_last\n"
  "pf_guard_low_last:\n"
  "  .skip 1\n"
  "  .globl pf_data\n"
  "pf_data:\n"
  "  .set pf_value, 0x2545f491\n"
  "  .rept " PF_EXPAND(PF_DATA_PAGES) " * 512 - 1\n"
  "  .dword pf_value * 0x9e3779b1\n"
  "  .set pf_value, (pf_value * 1103515245 + 12345) & 0x7fffffff\n"
  "  .endr\n"
  "  .globl pf_data_last\n"
  "pf_data_last:\n"
  "  .dword 0x0123456789abcdef\n"
  "  .globl pf_guard_high\n"
  "pf_guard_high:\n"
  "  .skip 4095\n"
  "  .globl pf_guard_high_last\n"
  "pf_guard_high_last:\n"
  "  .skip 1\n"
  "  .text\n");

extern const uint64_t pf_data[];
extern char pf_stream_load[];
extern char pf_stream_slow_load[];

// The doublewords of the data pages as the assembler lays them out, for
// expected sums that must not read the pages themselves
static inline uint64_t pf_data_sum(uint64_t first, uint64_t count, uint64_t step)
{
  uint64_t words = PF_DATA_PAGES * 512;
  uint64_t value = 0x2545f491;
  uint64_t next = first;
  uint64_t sum = 0;
  for (uint64_t index = 0; index < words && count != 0; index++) {
    if (index == next) {
      sum += index == words - 1 ? 0x0123456789abcdefull : value * 0x9e3779b1ull;
      next += step;
      count--;
    }
    value = (value * 1103515245ull + 12345) & 0x7fffffff;
  }
  return sum;
}

// a0 address, a1 count, a2 stride; returns the sum of the doublewords in a0.
// The three dependent adds keep the load two bundles behind the branch, so
// the load of the wrong path after the last iteration never reaches E3.
asm(
  "  .text\n"
  "  .globl pf_stream\n"
  "pf_stream:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  .globl pf_stream_load\n"
  "pf_stream_load:\n"
  "  ld t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n"
  "  .globl pf_stream_bytes\n"
  "pf_stream_bytes:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  lbu t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

// Thirty-two dependent adds, about as many cycles
#define PF_DELAY \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n" \
  "  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n  addi t1, t1, 1\n"

// The same loop with some thirty cycles of work ahead of each load, so that
// the request a hitting load makes allocates well before the next load
asm(
  "  .text\n"
  "  .globl pf_stream_slow\n"
  "pf_stream_slow:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  PF_DELAY
  "  .globl pf_stream_slow_load\n"
  "pf_stream_slow_load:\n"
  "  ld t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

// The same loop with a load of its own, for warming lines before a test
asm(
  "  .text\n"
  "  .globl pf_warm\n"
  "pf_warm:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  .globl pf_warm_load\n"
  "pf_warm_load:\n"
  "  ld t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

uint64_t pf_stream(uint64_t address, uint64_t count, int64_t stride);
uint64_t pf_warm(uint64_t address, uint64_t count, int64_t stride);
uint64_t pf_stream_slow(uint64_t address, uint64_t count, int64_t stride);
uint64_t pf_stream_bytes(uint64_t address, uint64_t count, int64_t stride);

#endif
