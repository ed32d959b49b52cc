// Timer interrupts faster than a long translated region completes: every
// interrupt rolls the region back, the interrupted guest code must still make
// progress, and the results must equal those of a run in guest mode
#include "lib.h"
#include "native.h"

uint64_t xlate_long_region(uint64_t a, uint64_t b, uint64_t c, uint64_t d);
uint64_t xlate_short_region(uint64_t a, uint64_t b);

static volatile uint64_t interrupts;
static volatile uint64_t period = 1200;

asm(
"  .text\n"
"  .globl xlate_long_region\n"
"xlate_long_region:\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1000\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1001\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1002\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1003\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1004\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1005\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1006\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1007\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1008\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1009\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1010\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1011\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1012\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1013\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1014\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1015\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1016\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1017\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1018\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1019\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1020\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1021\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1022\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1023\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1024\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1025\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1026\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1027\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1028\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1029\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1030\n"
"  mul a0, a0, a3\n"
"  divu a0, a0, a2\n"
"  addi a0, a0, 1031\n"
"  mul a0, a0, a3\n"
"  add a0, a0, a1\n"
"  ret\n"
"  .globl xlate_short_region\n"
"xlate_short_region:\n"
"  add a0, a0, a1\n"
"  slli t1, a0, 3\n"
"  xor a0, a0, t1\n"
"  srli t2, a0, 11\n"
"  add a0, a0, t2\n"
"  ret\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == ((1ul << 63) | 7)) {
    interrupts++;
    csr_write(CSR_MTIMECMP, csr_read(time) + period);
    return epc;
  }
  printf_lite("unexpected trap cause %lx epc %lx\n", cause, epc);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t run(void)
{
  uint64_t value = 0x12345;
  for (uint64_t i = 0; i < 24; i++) {
    value = xlate_long_region(value | 1, i, 3 + (i & 7), 0x9e3779b97f4a7c15ull);
    value = xlate_short_region(value, i);
  }
  return value;
}

int main(void)
{
  uint64_t guest;
  uint64_t translated;
  guest = run();
  native_setup();
  csr_write(CSR_MTIMECMP, csr_read(time) + period);
  csr_set(mie, 1 << 7);
  csr_set(mstatus, MSTATUS_MIE);
  translated = run();
  csr_clear(mstatus, MSTATUS_MIE);
  native_off();
  printf_lite("native_interrupt %lx %lx interrupts %ld\n", guest, translated, interrupts);
  return guest == translated && interrupts > 10 ? 0 : 1;
}
