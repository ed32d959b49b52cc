// Native runahead from a held bundle whose trigger refill fails with SLVERR
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define CALLS 8
// The bench answers every read of this page with SLVERR
#define ERROR_BASE 0x80800000ul

// a0 failing line, a1 line sent in runahead, a3 result, a4 count
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_error\n"
  "ra_error:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_error_load\n"
  "ra_error_load:\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t1, a4\n"
  "  ld t2, 0(a1)\n"
  "  add a3, a3, t2\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

extern char ra_error_load[];

#define LINE_VALUE(i) (0x900ul + (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)

static const uint64_t good[(CALLS + 4) * 8] __attribute__((aligned(4096))) = {
  LINES_4(0), LINES_4(4), LINES_4(8)
};

#define MARKER 0x55ul

static volatile uint64_t faults;
static volatile uint64_t fault_epc;
static volatile uint64_t fault_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 5 && tval >= ERROR_BASE && tval < ERROR_BASE + 4096) {
    faults++;
    fault_epc = epc;
    fault_tval = tval;
    regs[6] = MARKER;
    return epc + 4;
  }
  printf_lite("runahead_entry_error: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(60);
}

// Zero from a device read, which runahead never makes, so an episode of an
// earlier call cannot send the line ahead of its own call
static uint64_t fresh(uint64_t address)
{
  return address + dev_read(DEV_SCRATCH);
}

static uint64_t error_call(uint64_t bad, uint64_t line, uint64_t count)
{
  register uint64_t a0 asm("a0") = fresh(bad);
  register uint64_t a1 asm("a1") = fresh((uint64_t)&good[8 * line]);
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = count;
  asm volatile ("call ra_error" : "+r"(a0), "+r"(a1), "=r"(a3), "+r"(a4) : : "ra", "t1", "t2", "memory");
  return a3;
}

int main(void)
{
  native_setup();
  native_setup_runahead(8);

  // The first call runs in guest mode and installs the lookup entry
  for (uint64_t i = 0; i < 4; i++) {
    uint64_t before = faults;
    uint64_t result = error_call(ERROR_BASE + 256 * i, CALLS + i, i);
    check(faults == before + 1, 2);
    check(result == MARKER + i + 1 + 0x900 + CALLS + i, 3);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }

  int episodes = 0;
  for (uint64_t i = 0; i < CALLS; i++) {
    uint64_t address = ERROR_BASE + 1024 + 64 * i + 8 * (i % 8);
    uint64_t before = faults;
    uint64_t entries = dev_read(DEV_RUNAHEAD_COUNT);
    uint64_t result = error_call(address, i, i);
    episodes += dev_read(DEV_RUNAHEAD_COUNT) != entries;
    if (faults != before + 1 || fault_epc != (uint64_t)ra_error_load || fault_tval != address) {
      printf_lite("runahead_entry_error: call %lu faults %lu epc %lx tval %lx\n", i, faults - before, fault_epc,
                  fault_tval);
      exit(4);
    }
    check(result == MARKER + i + 1 + 0x900 + i, 5);
  }
  native_off();
  printf_lite("runahead_entry_error: %lu faults, %d calls with an episode\n", faults, episodes);
  check(episodes == CALLS, 6);
  return 0;
}
