// Loads of a native loop that join a prefetch whose read ends in an error
// (design review row 22). Every line but each eighth is cached first, so
// the native loop trains on hits and asks for each eighth line some thirty
// cycles before its own load, which joins the prefetch. The error is the joining load's
// own, so the region rolls back, and the replay in guest mode reads the line
// again and gets the data, which the reference checks at every commit point. A guest-mode iteration
// between two native ones can meet a failed read too, and then takes a
// precise load access fault; the trap routine below retries the load, and
// the comparison leaves out its records, since the reference has no bus
// errors.
#include "prefetch_native.h"

#define LINES (PF_DATA_PAGES * 64)

asm(
  "  .text\n"
  "  .balign 4\n"
  "  .globl native_setup_trap\n"
  "  .type native_setup_trap, @function\n"
  "native_setup_trap:\n"
  "  csrw mscratch, t0\n"
  "  csrr t0, mcause\n"
  "  addi t0, t0, -5\n"
  "  bnez t0, 1f\n"
  "  csrr t0, mscratch\n"
  "  mret\n"
  "1:\n"
  "  li t0, 0x40000000\n"
  "  csrr t1, mcause\n"
  "  ori t1, t1, 0x80\n"
  "  sd t1, 0(t0)\n"
  "2:\n"
  "  j 2b\n"
  "  .size native_setup_trap, .-native_setup_trap\n");

int main(void)
{
  uint64_t sum;

  asm volatile("la t0, native_setup_trap\n csrw mtvec, t0" ::: "t0");
  for (uint64_t group = 0; group < LINES / 8; group++) {
    (void)pf_warm((uint64_t)pf_data + 512 * group, 7, 64);
  }
  native_setup();
  pf_native_warm();
  prefetch_on(PREFETCH_CONTROL(1, 4));
  sum = pf_native_stream_slow((uint64_t)pf_data, LINES, 64);
  prefetch_check(0, 10);
  native_off();
  asm volatile("la t0, trap_entry\n csrw mtvec, t0" ::: "t0");
  check(sum == pf_data_sum(0, LINES, 8), 2);
  printf_lite("pf_join_error_native: sum %lx\n", sum);
  return 0;
}
