// A firmware bundle reads the device counter in LS0, and the next bundle's LS1
// load takes a load access fault from its refill: the read is performed once
// and the fault goes to the firmware exception vector at the second bundle.
#include "lib.h"
#include "native.h"

#define FIRMWARE_ENTRY     0x80380000ul
#define FIRMWARE_EXCEPTION 0x80380200ul
#define FAILING_BUNDLE     0x80380038ul
#define FAILING_LINE       0x80800000ul
#define CSR_DBTUINTVEC     0x7c9
#define CSR_DBTFWVEC       0x7ca
#define CSR_DBTSWUINT      0x7cc

volatile uint64_t firmware_results[4];

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  printf_lite("guest trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  native_setup();
  csr_write(CSR_DBTUINTVEC, FIRMWARE_ENTRY);
  csr_write(CSR_DBTFWVEC, FIRMWARE_EXCEPTION);
  for (int i = 0; i < 4; i++) {
    firmware_results[i] = ~0ul;
  }
  asm volatile ("fence" ::: "memory");
  uint64_t before = *(volatile uint64_t *)DEV_COUNTER;
  csr_write(CSR_DBTSWUINT, 1);
  asm volatile ("nop\n nop\n fence" ::: "memory");

  // less the guest's own first read
  uint64_t reads = *(volatile uint64_t *)DEV_COUNTER - before - 1;
  printf_lite("cause %lx tval %lx pc %lx, %ld firmware device reads\n", firmware_results[1],
              firmware_results[2], firmware_results[3], reads);
  native_off();
  return firmware_results[0] == 1 && firmware_results[1] == 5 && firmware_results[2] == FAILING_LINE
         && firmware_results[3] == FAILING_BUNDLE && reads == 1 ? 0 : 1;
}
