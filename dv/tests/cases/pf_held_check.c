// Tag checks against held loads. Each iteration's divide is followed by
// seven bundles of two loads, so when the divide holds W, the stages from E7
// to E2 hold loads and the requests of those past E3 wait in the queue with
// no idle tag port. That hold is no refill wait, so no check may take the
// port. A second loop holds W on a demand refill instead, where checks are
// allowed until its last beat arrives. The reference checks every value.
#define PF_DATA_PAGES 1
#include "prefetch_stream.h"

#define ITERATIONS 60
#define MISS_BASE  0x81000000ul

// Fourteen loads of one line and their sum into t0, shared by both loops
#define HELD_LOADS \
  "  ld a3, 0(a0)\n" \
  "  ld a4, 8(a0)\n" \
  "  ld a5, 16(a0)\n" \
  "  ld a6, 24(a0)\n" \
  "  ld a7, 32(a0)\n" \
  "  ld t2, 40(a0)\n" \
  "  ld t3, 48(a0)\n" \
  "  ld t5, 56(a0)\n" \
  "  ld t6, 64(a0)\n" \
  "  ld s2, 72(a0)\n" \
  "  ld s3, 80(a0)\n" \
  "  ld s4, 88(a0)\n" \
  "  ld s5, 96(a0)\n" \
  "  ld s6, 104(a0)\n" \
  "  add t0, t0, a3\n" \
  "  add t0, t0, a4\n" \
  "  add t0, t0, a5\n" \
  "  add t0, t0, a6\n" \
  "  add t0, t0, a7\n" \
  "  add t0, t0, t2\n" \
  "  add t0, t0, t3\n" \
  "  add t0, t0, t5\n" \
  "  add t0, t0, t6\n" \
  "  add t0, t0, s2\n" \
  "  add t0, t0, s3\n" \
  "  add t0, t0, s4\n" \
  "  add t0, t0, s5\n" \
  "  add t0, t0, s6\n"

// a0 address, a1 count, a2 divisor; returns the sum in a0. The divide is
// followed by seven bundles of two loads, so while it waits in W the stages
// from E7 to E2 all hold loads.
asm(
  "  .text\n"
  "  .globl pf_held_loop\n"
  "pf_held_loop:\n"
  "  li t0, 0\n"
  "  li t4, 1000000007\n"
  "1:\n"
  "  div t4, t4, a2\n"
  HELD_LOADS
  "  addi t4, t4, 1000\n"
  "  addi a0, a0, 64\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  add a0, a0, t4\n"
  "  ret\n");

// The same with a load that misses in place of the divide: a line 4 KB on
// each time, a step no entry holds, so W waits on a demand refill, and the
// checks it allows end with the refill's last beat. a2 is the address of the
// missing loads.
asm(
  "  .text\n"
  "  .globl pf_held_miss_loop\n"
  "pf_held_miss_loop:\n"
  "  li t0, 0\n"
  "  li t4, 0\n"
  "1:\n"
  "  ld t4, 0(a2)\n"
  HELD_LOADS
  "  add t0, t0, t4\n"
  "  li t4, 4096\n"
  "  add a2, a2, t4\n"
  "  addi a0, a0, 64\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

// The loop uses callee-saved registers, which the call must keep
static uint64_t pf_held_call(uint64_t address, uint64_t count, uint64_t third, int miss)
{
  register uint64_t a0 asm("a0") = address;
  register uint64_t a1 asm("a1") = count;
  register uint64_t a2 asm("a2") = third;
  if (miss) {
    asm volatile("call pf_held_miss_loop"
                 : "+r"(a0), "+r"(a1), "+r"(a2)
                 :
                 : "ra", "t0", "t2", "t3", "t4", "t5", "t6", "a3", "a4", "a5", "a6", "a7", "s2",
                   "s3", "s4", "s5", "s6", "memory");
    return a0;
  }
  asm volatile("call pf_held_loop"
               : "+r"(a0), "+r"(a1)
               : "r"(a2)
               : "ra", "t0", "t2", "t3", "t4", "t5", "t6", "a3", "a4", "a5", "a6", "a7", "s2",
                 "s3", "s4", "s5", "s6", "memory");
  return a0;
}

int main(void)
{
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum;

  // The whole page cached, so every request names a cached line of the page
  (void)pf_warm(data, 64, 64);
  prefetch_on(PREFETCH_CONTROL(4, 4));
  sum = pf_held_call(data, ITERATIONS, 3, 0);
  prefetch_check(0, 10);
  prefetch_on(PREFETCH_CONTROL(4, 4));
  sum += pf_held_call(data, ITERATIONS, MISS_BASE, 1);
  prefetch_check(0, 20);
  printf_lite("pf_held_check: sum %lx\n", sum);
  return 0;
}
