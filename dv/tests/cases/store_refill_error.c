// Committed stores whose write-allocate refill fails
#include "lib.h"
#include "lod_csr.h"

#define ERROR_BASE 0x80900000ul
#define GOOD_BASE 0x80a00000ul
#define BUSERR_CAUSE ((1ul << 63) | LOD_IRQ_BUSERR)
#define WAIT_LOOPS 20000

static volatile uint64_t interrupt_count;
static volatile uint64_t status_seen;
static volatile uint64_t fault_count;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == BUSERR_CAUSE) {
    interrupt_count++;
    status_seen = lod_csr_read(LOD_CSR_DBTSTATUS);
    lod_csr_write(LOD_CSR_DBTSTATUS, 0);
    return epc;
  }
  if ((cause >> 63) == 0 && (cause == 5 || cause == 7)) {
    fault_count++;
    last_cause = cause;
    last_tval = tval;
    uint16_t low = *(uint16_t *)epc;
    return epc + ((low & 3) == 3 ? 4 : 2);
  }
  printf_lite("store_refill_error: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static void wait_for_interrupts(uint64_t count, int code)
{
  for (int i = 0; i < WAIT_LOOPS && interrupt_count < count; i++) {
    asm volatile ("" ::: "memory");
  }
  if (interrupt_count != count) {
    printf_lite("store_refill_error: %lu bus-error interrupts, expected %lu\n", interrupt_count, count);
    exit(code);
  }
}

int main(void)
{
  volatile uint64_t *good = (volatile uint64_t *)GOOD_BASE;

  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 2);
  csr_set(mie, LOD_MIP_BUSERR);
  csr_set(mstatus, MSTATUS_MIE);

  // One failing store, then stores and loads of good lines
  *(volatile uint64_t *)ERROR_BASE = 0xaaaa;
  good[0] = 0x1111;
  good[8] = 0x2222;
  check(good[0] == 0x1111, 3);
  wait_for_interrupts(1, 4);
  check(status_seen & LOD_DBTSTATUS_BUSERR, 5);
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 6);
  check((csr_read(mip) & LOD_MIP_BUSERR) == 0, 7);
  asm volatile ("fence" ::: "memory");
  check(good[8] == 0x2222, 8);

  // A byte store with interrupts off: the status and the pending bit stay
  // until software clears the status
  csr_clear(mstatus, MSTATUS_MIE);
  *(volatile uint8_t *)(ERROR_BASE + 0x43) = 0x5a;
  good[16] = 0x3333;
  asm volatile ("fence" ::: "memory");
  for (int i = 0; i < WAIT_LOOPS && !(csr_read(mip) & LOD_MIP_BUSERR); i++) {
  }
  check(csr_read(mip) & LOD_MIP_BUSERR, 10);
  check(lod_csr_read(LOD_CSR_DBTSTATUS) & LOD_DBTSTATUS_BUSERR, 11);
  lod_csr_write(LOD_CSR_DBTSTATUS, 0);
  check((csr_read(mip) & LOD_MIP_BUSERR) == 0, 12);
  csr_set(mstatus, MSTATUS_MIE);
  check(interrupt_count == 1, 13);
  check(good[16] == 0x3333, 14);

  // A load of the same bytes right behind the failing store: it takes the
  // store's data or waits for the refill and faults, never anything else
  uint64_t value = 0;
  uint64_t faults_before = fault_count;
  asm volatile ("sd %1, 0(%2)\n  ld %0, 0(%2)\n"
                : "=&r"(value) : "r"(0xbbbbul), "r"(ERROR_BASE + 0x80) : "memory");
  if (fault_count == faults_before) {
    check(value == 0xbbbb, 20);
  } else {
    check(last_cause == 5 && last_tval == ERROR_BASE + 0x80, 21);
  }
  wait_for_interrupts(2, 22);

  // Later loads of a failing line are precise load access faults
  asm volatile ("fence" ::: "memory");
  faults_before = fault_count;
  asm volatile ("ld %0, 0(%1)" : "=r"(value) : "r"(ERROR_BASE) : "memory");
  check(fault_count == faults_before + 1 && last_cause == 5 && last_tval == ERROR_BASE, 23);

  // A failing store in front of more stores than the buffer holds
  *(volatile uint64_t *)(ERROR_BASE + 0xc0) = 0xcccc;
  for (int i = 0; i < 48; i++) {
    good[64 + 8 * i] = 0x4000 + i;
  }
  wait_for_interrupts(3, 30);
  for (int i = 0; i < 48; i++) {
    check(good[64 + 8 * i] == 0x4000ul + i, 31);
  }
  check(interrupt_count == 3, 32);
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 33);

  printf_lite("store_refill_error: %lu interrupts, %lu faults\n", interrupt_count, fault_count);
  return 0;
}
