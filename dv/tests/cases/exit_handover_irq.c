// Decoder hand-over at predicted exits under random machine software
// interrupts, compared with a run in guest mode
#include "lib.h"
#include "native.h"
#include "exit_handover.h"

#define WARM_ROUNDS 40
#define SITE_ROUNDS 40

static volatile uint64_t interrupts;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == ((1ul << 63) | 3)) {
    interrupts++;
    dev_write(DEV_MSIP, 0);
    (void)dev_read(DEV_MSIP);
    return epc;
  }
  printf_lite("unexpected trap cause %lx epc %lx\n", cause, epc);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t run(void)
{
  uint64_t total = handover_rounds(WARM_ROUNDS);
  for (int round = 0; round < SITE_ROUNDS; round++) {
    total += handover_sites();
  }
  return total;
}

int main(void)
{
  native_off();
  uint64_t guest = run();

  native_setup();
  (void)handover_rounds(2);
  for (volatile int i = 0; i < 200; i++) {
  }
  dev_write(DEV_RANDOM_MASK, 1);
  csr_set(mie, 1 << 3);
  csr_set(mstatus, MSTATUS_MIE);
  uint64_t translated = run();
  csr_clear(mstatus, MSTATUS_MIE);
  dev_write(DEV_RANDOM_MASK, 0);
  dev_write(DEV_MSIP, 0);
  native_off();
  printf_lite("exit_handover %lx %lx interrupts %ld\n", guest, translated, interrupts);
  return guest == translated && interrupts > 5 ? 0 : 1;
}
