// Strided sum whose native loop reads each missing load in its own bundle
#include "lib.h"
#include "native.h"

#define ARRAY_BASE 0x81000000ul
#define WARM_BASE  0x81800000ul

// a0 address, a1 sum, a2 count, a3 destination
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_same_loop\n"
  "ra_same_loop:\n"
#ifdef COPY
  "  ld t0, 0(a0)\n"
  "  sd t0, 0(a3)\n"
  "  addi a0, a0, 64\n"
  "  addi a3, a3, 8\n"
#else
  "  ld t0, 0(a0)\n"
  "  add a1, a1, t0\n"
  "  addi a0, a0, 64\n"
#endif
  "  addi a2, a2, -1\n"
  "  bnez a2, ra_same_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static uint64_t copied[256];

static uint64_t same_loop(uint64_t address, uint64_t count)
{
  register uint64_t a0 asm("a0") = address;
  register uint64_t a1 asm("a1") = 0;
  register uint64_t a2 asm("a2") = count;
  register uint64_t a3 asm("a3") = (uint64_t)copied;
  asm volatile ("call ra_same_loop" : "+r"(a0), "+r"(a1), "+r"(a2), "+r"(a3) : : "ra", "t0", "memory");
  return a1;
}

int main(void)
{
  native_setup();
  csr_write(0x7c3, 16);
  csr_set(0x7c0, 4);

  // The first call runs in guest mode and installs the lookup entry
  uint64_t sum = 0;
  for (int i = 0; i < 4; i++) {
    sum += same_loop(WARM_BASE + 4096ul * i, 1);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
  sum += same_loop(ARRAY_BASE, 256);
  native_off();
  check(sum == 0, 2);
  for (int i = 0; i < 256; i++) {
    check(copied[i] == 0, 3);
  }
  return 0;
}
