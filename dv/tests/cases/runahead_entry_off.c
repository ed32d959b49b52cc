// Runahead turned off by a dbtctrl write around a held bundle
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define CALLS 4
#define WARM_BASE 0x81800000ul

void native_setup_runahead_off(void);
void off_after_call(uint64_t held, uint64_t *after);

// a0 held line, a3 result, a4 count
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_off\n"
  "ra_off:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_off_region\n"
  "ra_off_region:\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t1, a4\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n"

  // Clears the runahead bit of dbtctrl, skipped by the reference
  "  .section .text.native_setup_runahead_off, \"ax\"\n"
  "  .globl native_setup_runahead_off\n"
  "native_setup_runahead_off:\n"
  "  csrr t0, marchid\n"
  "  bnez t0, 1f\n"
  "  li t0, 4\n"
  "  csrc 0x7c0, t0\n"
  "1:\n"
  "  li t0, 0\n"
  "  ret\n"
  "  .text\n"

  // a0 held line, a1 four lines to load after the write. The call returns
  // straight into the write, so the runahead path of the call's episode
  // reaches it and the loads behind it.
  "  .globl off_after_call\n"
  "off_after_call:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  sd a1, 8(sp)\n"
  "  li a4, 0\n"
  "  call ra_off\n"
  "  call native_setup_runahead_off\n"
  "  ld a1, 8(sp)\n"
  "  ld t0, 0(a1)\n"
  "  ld t1, 64(a1)\n"
  "  ld t2, 128(a1)\n"
  "  ld t3, 192(a1)\n"
  "  add t0, t0, t1\n"
  "  add t2, t2, t3\n"
  "  add t0, t0, t2\n"
  "  add a3, a3, t0\n"
  "  sd a3, 0(a1)\n"
  "  ld ra, 0(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n");

#define LINE_VALUE(i) (0x4400ul + (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)
#define LINES_16(i) LINES_4(i), LINES_4(i + 4), LINES_4(i + 8), LINES_4(i + 12)

static uint64_t lines[32 * 8] __attribute__((aligned(4096))) = {LINES_16(0), LINES_16(16)};

// Zero from a device read, which runahead never makes, so an episode of an
// earlier call cannot send the line ahead of its own call
static uint64_t fresh(uint64_t address)
{
  return address + dev_read(DEV_SCRATCH);
}

static uint64_t off_call(uint64_t held, uint64_t count)
{
  register uint64_t a0 asm("a0") = fresh(held);
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = count;
  asm volatile ("call ra_off" : "+r"(a0), "=r"(a3), "+r"(a4) : : "ra", "t1", "memory");
  return a3;
}

static int episodes(uint64_t before)
{
  return (int)(dev_read(DEV_RUNAHEAD_COUNT) - before);
}

int main(void)
{
  native_setup();
  native_setup_runahead(16);

  // The first call runs in guest mode and installs the lookup entry
  for (uint64_t i = 0; i < 4; i++) {
    check(off_call(WARM_BASE + 4096 * i, i) == i + 1, 2);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }

  // Runahead on: one episode a call
  int line = 0;
  for (int i = 0; i < CALLS; i++, line++) {
    uint64_t before = dev_read(DEV_RUNAHEAD_COUNT);
    check(off_call((uint64_t)&lines[8 * line], (uint64_t)line) == 0x4400ul + 2 * (uint64_t)line + 1, 3);
    if (episodes(before) != 1) {
      printf_lite("runahead_entry_off: on, call %d: %d episodes\n", i, episodes(before));
      exit(4);
    }
  }

  // Turned off by the write that retires right before each call
  for (int i = 0; i < CALLS; i++, line++) {
    uint64_t before = dev_read(DEV_RUNAHEAD_COUNT);
    native_setup_runahead(16);
    native_setup_runahead_off();
    check(off_call((uint64_t)&lines[8 * line], (uint64_t)line) == 0x4400ul + 2 * (uint64_t)line + 1, 5);
    if (episodes(before) != 0) {
      printf_lite("runahead_entry_off: off, call %d: %d episodes\n", i, episodes(before));
      exit(6);
    }
  }

  // Turned off on the runahead path: the call's own episode runs, the write
  // retires only in the replay, and the four misses behind it start none
  native_setup_runahead(16);
  uint64_t before = dev_read(DEV_RUNAHEAD_COUNT);
  uint64_t held = fresh((uint64_t)&lines[8 * line]);
  uint64_t *after = &lines[8 * (line + 1)];
  off_after_call(held, after);
  int seen = episodes(before);
  uint64_t expected = 0x4400ul + (uint64_t)line + 1;
  for (int i = 1; i <= 4; i++) {
    expected += 0x4400ul + (uint64_t)(line + i);
  }
  uint64_t control = csr_read(0x7c0);
  native_off();
  printf_lite("runahead_entry_off: %d episodes around the write on the runahead path, dbtctrl %lx\n", seen,
              control);
  check(after[0] == expected, 7);
  check(seen == 1, 8);
  check((control & 4) == 0, 9);
  return 0;
}
