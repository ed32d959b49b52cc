// Within one firmware bundle the loads are performed before the stores: the
// LS1 load of SEIP reads the line before the LS0 store to the delay mask raises it.
#include "lib.h"
#include "native.h"

#define FIRMWARE_ENTRY     0x80380000ul
#define FIRMWARE_EXCEPTION 0x80380200ul
#define CSR_DBTUINTVEC     0x7c9
#define CSR_DBTFWVEC       0x7ca
#define CSR_DBTSWUINT      0x7cc

volatile uint64_t firmware_results[3];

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
  for (int i = 0; i < 3; i++) {
    firmware_results[i] = ~0ul;
  }
  *(volatile uint64_t *)DEV_SEIP = 0;
  *(volatile uint64_t *)DEV_DELAY = 0;
  asm volatile ("fence" ::: "memory");
  csr_write(CSR_DBTSWUINT, 1);
  asm volatile ("nop\n nop\n fence" ::: "memory");
  uint64_t line_after = *(volatile uint64_t *)DEV_SEIP;
  *(volatile uint64_t *)DEV_SEIP = 0;
  printf_lite("SEIP read in firmware %lx, by the guest after %lx, exception %lx\n", firmware_results[1],
              line_after, firmware_results[2]);
  native_off();
  return firmware_results[0] == 1 && firmware_results[1] == 0 && line_after == 1
         && firmware_results[2] == ~0ul ? 0 : 1;
}
