// Design-review row 8: exceptions in firmware context go to the firmware
// exception vector with their cause, PC and address, never to a guest trap or a
// rollback. Firmware is entered through dbtswuint; its routines are in
// native_firmware.nat.
#include "lib.h"
#include "native.h"

#define FIRMWARE_ENTRY     0x80380000ul
#define FIRMWARE_EXCEPTION 0x80380200ul
#define CSR_DBTUINTVEC     0x7c9
#define CSR_DBTFWVEC       0x7ca
#define CSR_DBTSWUINT      0x7cc

volatile uint64_t firmware_results[8];
static volatile uint64_t guest_traps;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  guest_traps++;
  printf_lite("guest trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static int run(uint64_t request, uint64_t exception_cause, uint64_t exception_tval)
{
  for (int i = 0; i < 8; i++) {
    firmware_results[i] = ~0ul;
  }
  asm volatile ("fence" ::: "memory");
  csr_write(CSR_DBTSWUINT, request);
  asm volatile ("nop\n nop\n fence" ::: "memory");
  int ok = firmware_results[0] == request && firmware_results[1] == 4;
  if (exception_cause) {
    // An illegal bundle reports its own address as tval
    uint64_t tval = exception_tval ? exception_tval : firmware_results[4];
    ok = ok && firmware_results[2] == exception_cause && firmware_results[3] == tval
         && firmware_results[4] >= FIRMWARE_ENTRY && firmware_results[4] < FIRMWARE_EXCEPTION;
  } else {
    ok = ok && firmware_results[2] == ~0ul;
  }
  printf_lite("request %ld: %lx %lx %lx %lx %lx\n", request, firmware_results[0], firmware_results[1],
              firmware_results[2], firmware_results[3], firmware_results[4]);
  return ok;
}

int main(void)
{
  int ok = 1;
  native_setup();
  csr_write(CSR_DBTUINTVEC, FIRMWARE_ENTRY);
  csr_write(CSR_DBTFWVEC, FIRMWARE_EXCEPTION);
  ok &= run(0, 0, 0);
  ok &= run(1, 33, 0);
  ok &= run(2, 5, 0x10000000);
  ok &= run(0, 0, 0);
  native_off();
  return ok && guest_traps == 0 ? 0 : 1;
}
