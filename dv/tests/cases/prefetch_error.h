// Trap handling of the prefetch bus-error tests. A load access fault in the
// data pages is retried, because the memory answers only the first read of
// each line there with an error; one in the persistent error range is skipped.
#ifndef PREFETCH_ERROR_H
#define PREFETCH_ERROR_H

#include "prefetch_stream.h"

#define PERSISTENT_BASE  0x81000000ul
#define PERSISTENT_BYTES 0x4000ul

static volatile uint64_t retried;
static volatile uint64_t skipped;
static volatile uint64_t bad_traps;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  uint64_t data = (uint64_t)pf_data;
  (void)regs;
  if (cause == 5 && epc == (uint64_t)pf_stream_load && tval >= data
      && tval < data + PF_DATA_PAGES * 4096) {
    retried++;
    return epc;
  }
  if (cause == 5 && epc == (uint64_t)pf_stream_load && tval >= PERSISTENT_BASE
      && tval < PERSISTENT_BASE + PERSISTENT_BYTES) {
    skipped++;
    return epc + 4;
  }
  bad_traps++;
  printf_lite("prefetch error: trap cause %lx at %lx address %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

// Nothing may set the bus-error status or raise interrupt 16
static inline void enable_bus_error_interrupt(void)
{
  lod_csr_write(LOD_CSR_DBTSTATUS, 0);
  csr_set(mie, LOD_MIP_BUSERR);
  csr_set(mstatus, MSTATUS_MIE);
}

#endif
