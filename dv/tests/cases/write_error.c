// Error responses on writes: a device store and line writebacks answered
// with an error raise interrupt 16 and set dbtstatus.BUSERR
#include "lib.h"
#include "lod_csr.h"

#define UNMAPPED_DEVICE 0x20000000ul
#define ERROR_BASE 0x80b00000ul
#define WAY_BYTES 0x4000ul
#define BUSERR_CAUSE ((1ul << 63) | LOD_IRQ_BUSERR)
#define WAIT_LOOPS 40000

static volatile uint64_t interrupt_count;
static volatile uint64_t status_seen;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == BUSERR_CAUSE) {
    interrupt_count++;
    status_seen = lod_csr_read(LOD_CSR_DBTSTATUS);
    lod_csr_write(LOD_CSR_DBTSTATUS, 0);
    return epc;
  }
  printf_lite("write_error: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static void wait_for_interrupts(uint64_t count, int code)
{
  for (int i = 0; i < WAIT_LOOPS && interrupt_count < count; i++) {
    asm volatile ("" ::: "memory");
  }
  if (interrupt_count != count) {
    printf_lite("write_error: %lu bus-error interrupts, expected %lu\n", interrupt_count, count);
    exit(code);
  }
  if (!(status_seen & LOD_DBTSTATUS_BUSERR)) {
    printf_lite("write_error: dbtstatus %lx in the handler\n", status_seen);
    exit(code + 1);
  }
}

// Dirty a line of the error range, then evict it with the other lines of its set
static void evict(uint64_t line, uint64_t value)
{
  *(volatile uint64_t *)line = value;
  for (uint64_t way = 1; way <= 16; way++) {
    (void)*(volatile uint64_t *)(line + way * WAY_BYTES + 0x100000);
  }
}

int main(void)
{
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 2);
  csr_set(mie, LOD_MIP_BUSERR);
  csr_set(mstatus, MSTATUS_MIE);

  // A device store that the bus refuses
  *(volatile uint64_t *)UNMAPPED_DEVICE = 0x1234;
  wait_for_interrupts(1, 3);

  // A dirty line whose writeback is refused
  evict(ERROR_BASE, 0x5678);
  wait_for_interrupts(2, 5);

  // The same through FENCE.I, which writes back every dirty line
  *(volatile uint64_t *)(ERROR_BASE + 0x40) = 0x9abc;
  asm volatile ("fence.i" ::: "memory");
  wait_for_interrupts(3, 7);

  // Masked: the status and the pending bit stay until software clears them
  csr_clear(mstatus, MSTATUS_MIE);
  *(volatile uint32_t *)(UNMAPPED_DEVICE + 4) = 0x55;
  asm volatile ("fence" ::: "memory");
  for (int i = 0; i < WAIT_LOOPS && !(csr_read(mip) & LOD_MIP_BUSERR); i++) {
  }
  check(csr_read(mip) & LOD_MIP_BUSERR, 10);
  check(lod_csr_read(LOD_CSR_DBTSTATUS) & LOD_DBTSTATUS_BUSERR, 11);
  lod_csr_write(LOD_CSR_DBTSTATUS, 0);
  check((csr_read(mip) & LOD_MIP_BUSERR) == 0, 12);
  csr_set(mstatus, MSTATUS_MIE);
  check(interrupt_count == 3, 13);

  // Stores elsewhere are untouched by the errors
  volatile uint64_t *good = (volatile uint64_t *)0x80c00000ul;
  good[0] = 0x4242;
  asm volatile ("fence.i" ::: "memory");
  check(good[0] == 0x4242, 14);
  printf_lite("write_error: %lu interrupts\n", interrupt_count);
  return 0;
}
