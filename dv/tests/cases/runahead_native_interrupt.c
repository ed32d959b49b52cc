// An interrupt arriving while runahead runs a native region: on the cycle of
// entry, in mid-episode and around the return of the miss. Runahead must
// end, the region roll back to its last commit point and replay in guest
// mode, and the interrupt be taken with mepc at the checkpoint's guest PC.
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_irq\n"
  "ra_irq:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_irq_checkpoint\n"
  "ra_irq_checkpoint:\n"
  "  sd a4, 0(a1)\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t1, a4\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

extern char ra_irq_checkpoint[];

#define LINE_BASE 0x81000000ul

static volatile uint64_t interrupts;
static volatile uint64_t interrupt_epc;
static uint64_t slot;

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
  printf_lite("runahead_native_interrupt: trap cause %lx epc %lx\n", cause, epc);
  exit(60);
}

static int line_next;

// One call with the line raised `delay` cycles after runahead entry, or no
// raise for a negative delay; returns the bench's status of the raise
static uint64_t episode(int64_t delay)
{
  uint64_t before = interrupts;
  if (delay >= 0) {
    dev_write(DEV_RUNAHEAD_DELAY, (uint64_t)delay);
    dev_write(DEV_RUNAHEAD_MASK, IRQ_LINE_MEI);
  }
  // Zero from a device read, which runahead never makes, so no earlier
  // episode prefetches the line
  uint64_t line = LINE_BASE + 4096ul * (uint64_t)line_next++ + dev_read(DEV_SCRATCH);
  register uint64_t a0 asm("a0") = line;
  register uint64_t a1 asm("a1") = (uint64_t)&slot;
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = 100;
  asm volatile ("call ra_irq" : "+r"(a0), "+r"(a1), "=r"(a3), "+r"(a4) :: "ra", "t1", "memory");
  if (a3 != 101 || a4 != 101 || slot != 101) {
    printf_lite("runahead_native_interrupt: delay %ld results %lx %lx %lx\n", delay, a3, a4, slot);
    exit(61);
  }
  if (delay < 0) {
    return 0;
  }
  for (int i = 0; i < 2000 && interrupts == before; i++) {
    asm volatile ("nop");
  }
  uint64_t status = dev_read(DEV_RUNAHEAD_STATUS);
  if (interrupts != before + 1) {
    printf_lite("runahead_native_interrupt: delay %ld: %lu interrupts\n", delay, interrupts - before);
    exit(62);
  }
  if ((status & 2) && interrupt_epc != (uint64_t)ra_irq_checkpoint) {
    printf_lite("runahead_native_interrupt: delay %ld raised in runahead, mepc %lx, checkpoint %lx\n",
                delay, interrupt_epc, (uint64_t)ra_irq_checkpoint);
    exit(63);
  }
  return status;
}

int main(void)
{
  native_setup();
  native_setup_runahead(8);
  csr_set(mie, 1ull << 11);
  csr_set(mstatus, MSTATUS_MIE);

  // Warm calls install the lookup entry and give the episode length
  for (int i = 0; i < 3; i++) {
    (void)episode(-1);
  }
  uint64_t length = dev_read(DEV_RUNAHEAD_LENGTH);
  printf_lite("runahead_native_interrupt: episodes of %lu cycles\n", length);
  check(length >= 16, 2);

  int in_runahead = 0;
  static const int64_t early[] = {0, 1, 2, 3, 5, 9};
  for (unsigned i = 0; i < sizeof(early) / sizeof(early[0]); i++) {
    uint64_t status = episode(early[i]);
    check((status & 2) != 0, 3);
    in_runahead++;
  }
  check((episode((int64_t)length / 2) & 2) != 0, 4);
  for (int64_t delay = (int64_t)length - 4; delay <= (int64_t)length + 1; delay++) {
    uint64_t status = episode(delay);
    in_runahead += (status & 2) != 0;
  }
  csr_clear(mstatus, MSTATUS_MIE);
  native_off();
  printf_lite("runahead_native_interrupt: %d interrupts raised in runahead\n", in_runahead);
  return 0;
}
