// Native runahead from a held bundle with a gated store ahead of it
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define CALLS 16

// a0 missing line, a1 line sent in runahead, a2 slots, a3 result, a4 count
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_gated\n"
  "ra_gated:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_gated_region\n"
  "ra_gated_region:\n"
  "  ld t0, 0(a2)\n"
  "  addi t0, t0, 1\n"
  "  sd t0, 0(a2)\n"
  "  ld t1, 0(a0)\n"
  "  sd t1, 8(a2)\n"
  "  add a3, t0, t1\n"
  "  sd a3, 16(a2)\n"
  "  ld t2, 0(a1)\n"
  "  add a3, a3, t2\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

// Two lines a call: the held load's and one that runahead sends
#define LINE_VALUE(i) (0x7700ul + (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)
#define LINES_16(i) LINES_4(i), LINES_4(i + 4), LINES_4(i + 8), LINES_4(i + 12)

static const uint64_t lines[2 * (CALLS + 4) * 8] __attribute__((aligned(4096))) = {
  LINES_16(0), LINES_16(16), LINES_4(32), LINES_4(36)
};
static uint64_t slots[4] __attribute__((aligned(64)));

// Zero from a device read, which runahead never makes, so an episode of an
// earlier call cannot send the line ahead of its own call
static uint64_t fresh(uint64_t address)
{
  return address + dev_read(DEV_SCRATCH);
}

static uint64_t gated(uint64_t line, uint64_t count)
{
  register uint64_t a0 asm("a0") = fresh((uint64_t)&lines[16 * line]);
  register uint64_t a1 asm("a1") = fresh((uint64_t)&lines[16 * line + 8]);
  register uint64_t a2 asm("a2") = (uint64_t)slots;
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = count;
  asm volatile ("call ra_gated" : "+r"(a0), "+r"(a1), "+r"(a2), "=r"(a3), "+r"(a4) : : "ra", "t0", "t1", "t2",
                "memory");
  return a3 + a4;
}

int main(void)
{
  native_setup();
  native_setup_runahead(8);

  // The first call runs in guest mode and installs the lookup entry
  uint64_t sum = 0;
  for (uint64_t i = 0; i < 4; i++) {
    sum += gated(CALLS + i, i);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }
  for (uint64_t i = 0; i < CALLS; i++) {
    uint64_t result = gated(i, i);
    uint64_t count = 4 + i + 1;
    uint64_t loaded = 0x7700ul + 2 * i;
    check(slots[0] == count, 2);
    check(slots[1] == loaded, 3);
    check(slots[2] == count + loaded, 4);
    check(result == count + loaded + loaded + 1 + i + 1, 5);
    sum += result;
  }
  native_off();
  printf_lite("runahead_entry_gated: counter %lu sum %lx\n", slots[0], sum);
  return 0;
}
