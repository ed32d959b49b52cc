// Trap routine of the prefetch bus-error tests. A load access fault at the
// stream's load is recorded with its address and skipped, and the load's
// register t2 is cleared, so the loop goes on and the program knows which
// words are missing from its sum. A fault at the warming load is retried,
// because the memory answers only the first read of a line in the data pages
// with an error. Any other trap ends the run.
//
// The routine has no load: a trap routine that loads would take over the
// stream's table entry. Retrying the stream's load would not do either,
// because the load trains at E3 before its error arrives, so its retry would
// train the same address again and set the stride to 0.
#ifndef PREFETCH_ERROR_H
#define PREFETCH_ERROR_H

#include "prefetch_stream.h"

#define PERSISTENT_BASE  0x81000000ul
#define PERSISTENT_BYTES 0x4000ul
#define FAULTS_MAX       1024

volatile uint64_t fault_count;
uint64_t fault_address[FAULTS_MAX];

asm(
  "  .text\n"
  "  .balign 4\n"
  "  .globl native_setup_error_trap\n"
  "  .type native_setup_error_trap, @function\n"
  "native_setup_error_trap:\n"
  "  csrw mscratch, t0\n"
  "  csrw sscratch, t1\n"
  "  csrr t0, mcause\n"
  "  li t1, 5\n"
  "  bne t0, t1, 3f\n"
  "  csrr t0, mepc\n"
  "  la t1, pf_warm_load\n"
  "  beq t0, t1, 2f\n"
  "  la t1, pf_stream_slow_load\n"
  "  beq t0, t1, 1f\n"
  "  la t1, pf_stream_load\n"
  "  bne t0, t1, 3f\n"
  "1:\n"
  "  la t0, fault_count\n"
  "  li t1, 1\n"
  "  amoadd.d t1, t1, (t0)\n"
  "  li t0, 1024\n"
  "  bgeu t1, t0, 3f\n"
  "  slli t1, t1, 3\n"
  "  la t0, fault_address\n"
  "  add t0, t0, t1\n"
  "  csrr t1, mtval\n"
  "  sd t1, 0(t0)\n"
  "  li t2, 0\n"
  "  csrr t0, mepc\n"
  "  addi t0, t0, 4\n"
  "  csrw mepc, t0\n"
  "2:\n"
  "  csrr t1, sscratch\n"
  "  csrr t0, mscratch\n"
  "  mret\n"
  "3:\n"
  "  li t0, 0x40000000\n"
  "  csrr t1, mcause\n"
  "  andi t1, t1, 0x3f\n"
  "  ori t1, t1, 0x80\n"
  "  sd t1, 0(t0)\n"
  "4:\n"
  "  j 4b\n"
  "  .size native_setup_error_trap, .-native_setup_error_trap\n");

// The trap routine in place, and nothing that may set the bus-error status or
// raise interrupt 16, which would reach the routine as a trap of another cause
static inline void error_trap_on(void)
{
  asm volatile("la t0, native_setup_error_trap\n csrw mtvec, t0" ::: "t0");
  lod_csr_write(LOD_CSR_DBTSTATUS, 0);
  csr_set(mie, LOD_MIP_BUSERR);
  csr_set(mstatus, MSTATUS_MIE);
}

static inline void error_trap_off(void)
{
  csr_clear(mstatus, MSTATUS_MIE);
  asm volatile("la t0, trap_entry\n csrw mtvec, t0" ::: "t0");
}

// Faults recorded inside a range
static inline uint64_t faults_in(uint64_t low, uint64_t bytes)
{
  uint64_t count = 0;
  for (uint64_t i = 0; i < fault_count && i < FAULTS_MAX; i++) {
    count += fault_address[i] >= low && fault_address[i] < low + bytes;
  }
  return count;
}

// Sum of a stream over the data pages, without the words whose loads faulted
static inline uint64_t pf_data_sum_faulted(uint64_t first, uint64_t count, uint64_t step)
{
  static uint8_t missing[PF_DATA_PAGES * 512];
  uint64_t words = PF_DATA_PAGES * 512;
  uint64_t value = 0x2545f491;
  uint64_t next = first;
  uint64_t sum = 0;

  for (uint64_t i = 0; i < fault_count && i < FAULTS_MAX; i++) {
    uint64_t index = (fault_address[i] - (uint64_t)pf_data) / 8;
    if (fault_address[i] >= (uint64_t)pf_data && index < words) {
      missing[index] = 1;
    }
  }
  for (uint64_t index = 0; index < words && count != 0; index++) {
    if (index == next) {
      if (!missing[index]) {
        sum += index == words - 1 ? 0x0123456789abcdefull : value * 0x9e3779b1ull;
      }
      next += step;
      count--;
    }
    value = (value * 1103515245ull + 12345) & 0x7fffffff;
  }
  return sum;
}

#endif
