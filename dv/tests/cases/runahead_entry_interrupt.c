// Interrupts swept one cycle at a time across a native runahead entry
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define WARM_BASE 0x81800000ul
#define SWEEP_BEFORE 24
#define SWEEP_AFTER 4

// a0 held line, a3 result, a4 count
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_held_irq\n"
  "ra_held_irq:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_held_irq_region\n"
  "ra_held_irq_region:\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t1, a4\n"
  "  ret\n"
  "  .globl ra_held_irq_end\n"
  "ra_held_irq_end:\n"
  "  .balign 4096\n"
  "  .text\n");

extern char ra_held_irq[];
extern char ra_held_irq_region[];
extern char ra_held_irq_end[];

#define LINE_VALUE(i) (0x6100ul + (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)
#define LINES_16(i) LINES_4(i), LINES_4(i + 4), LINES_4(i + 8), LINES_4(i + 12)

static const uint64_t lines[32 * 8] __attribute__((aligned(4096))) = {LINES_16(0), LINES_16(16)};

static volatile uint64_t interrupts;
static volatile uint64_t interrupt_epc;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == ((1ull << 63) | 11)) {
    interrupts++;
    interrupt_epc = epc;
    dev_write(DEV_MEIP, 0);
    (void)dev_read(DEV_MEIP);
    return epc;
  }
  printf_lite("runahead_entry_interrupt: trap cause %lx epc %lx\n", cause, epc);
  exit(60);
}

// Zero from a device read, which runahead never makes, so an episode of an
// earlier call cannot send the line ahead of its own call
static uint64_t fresh(uint64_t address)
{
  return address + dev_read(DEV_SCRATCH);
}

static uint64_t irq_call(uint64_t held, uint64_t count)
{
  register uint64_t a0 asm("a0") = fresh(held);
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = count;
  asm volatile ("call ra_held_irq" : "+r"(a0), "=r"(a3), "+r"(a4) : : "ra", "t1", "memory");
  return a3;
}

int main(void)
{
  native_setup();
  native_setup_runahead(16);
  csr_set(mie, 1ull << 11);
  csr_set(mstatus, MSTATUS_MIE);

  // The first call runs in guest mode and installs the lookup entry
  for (uint64_t i = 0; i < 4; i++) {
    check(irq_call(WARM_BASE + 4096 * i, i) == i + 1, 2);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }

  // Calibration: the raise is armed far out and disarmed after the call
  dev_write(DEV_DELAY, 1000000);
  dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
  check(irq_call((uint64_t)&lines[0], 0) == 0x6100ul + 1, 3);
  uint64_t entry = dev_read(DEV_ENTRY_DELAY);
  dev_write(DEV_DELAY_MASK, 0);
  printf_lite("runahead_entry_interrupt: entry %lu cycles after the mask write\n", entry);
  check(entry > SWEEP_BEFORE && entry < 1000, 4);

  int in_region = 0;
  int line = 1;
  for (uint64_t delay = entry - SWEEP_BEFORE; delay <= entry + SWEEP_AFTER; delay++, line++) {
    uint64_t before = interrupts;
    dev_write(DEV_DELAY, delay);
    dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
    uint64_t result = irq_call((uint64_t)&lines[8 * line], (uint64_t)line);
    for (int i = 0; i < 2000 && interrupts == before; i++) {
      asm volatile ("nop");
    }
    if (interrupts != before + 1) {
      printf_lite("runahead_entry_interrupt: delay %lu: %lu interrupts\n", delay, interrupts - before);
      exit(5);
    }
    uint64_t epc = interrupt_epc;
    if (epc >= (uint64_t)ra_held_irq && epc < (uint64_t)ra_held_irq_end) {
      if (epc != (uint64_t)ra_held_irq_region && epc != (uint64_t)ra_held_irq) {
        printf_lite("runahead_entry_interrupt: delay %lu: mepc %lx inside the region\n", delay, epc);
        exit(6);
      }
      in_region++;
    }
    check(result == 0x6100ul + (uint64_t)line + (uint64_t)line + 1, 7);
  }
  csr_clear(mstatus, MSTATUS_MIE);
  native_off();
  printf_lite("runahead_entry_interrupt: %d interrupts taken at the region's checkpoints\n", in_region);
  check(in_region > 0, 8);
  return 0;
}
