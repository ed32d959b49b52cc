// DBT and firmware CSRs: reset values, writable fields, the lock and the
// registers that stay with M-mode after it. Spike has no such CSRs, so the
// program checks itself.
#include "lib.h"

static volatile uint64_t trap_count;
static volatile uint64_t last_cause;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  trap_count++;
  last_cause = cause;
  regs[10] = 0xdead;
  return epc + 4;
}

// Writes a pattern, reads it back and checks it against the field mask
#define CHECK_FIELD(csr, pattern, mask, code) do {          \
    csr_write(csr, (pattern));                                \
    uint64_t seen_ = csr_read(csr);                           \
    if (seen_ != ((pattern) & (mask))) {                      \
      printf_lite("csr %x: wrote %lx read %lx\n", (csr), (uint64_t)(pattern), seen_); \
      exit(code);                                             \
    }                                                         \
  } while (0)

int main(void)
{
  const uint64_t ones = ~0ull;
  const uint64_t mixed = 0xa5a5f0f0c3c3966full;

  // Reset values
  check(csr_read(0x7c0) == 1, 2);
  check(csr_read(0x7c1) == 0, 3);
  check(csr_read(0x7c3) == 0, 4);
  check(csr_read(0x7c5) == 0, 5);
  check(csr_read(0x7cb) == 0, 6);
  check(csr_read(0x7d0) == ones, 7);
  check(csr_read(0x7e0) == 0, 8);
  check(csr_read(0x7e5) == 0, 9);
  check((csr_read(0x7c2) | csr_read(0x7c4) | csr_read(0x7c6) | csr_read(0x7c7)) == 0, 40);
  check((csr_read(0x7c8) | csr_read(0x7c9) | csr_read(0x7ca)) == 0, 41);
  check((csr_read(0x7e1) | csr_read(0x7e2) | csr_read(0x7e3) | csr_read(0x7e4)) == 0, 42);
  check((csr_read(0x7e6) | csr_read(0x7e7)) == 0, 43);
  check(csr_read(0x7e9) == 1, 44);

  // Writable fields of the DBT CSRs
  CHECK_FIELD(0x7c1, mixed, 0xffffull, 10);
  CHECK_FIELD(0x7c2, mixed, 0xffffull, 11);
  CHECK_FIELD(0x7c3, mixed, 0xffffull, 12);
  CHECK_FIELD(0x7c4, mixed, 0xfffffff000ull, 13);
  CHECK_FIELD(0x7c5, mixed, 0xffffffffffull, 14);
  CHECK_FIELD(0x7c6, mixed, 0xffffffffc0ull, 15);
  CHECK_FIELD(0x7c7, mixed, 0x1full, 16);
  CHECK_FIELD(0x7c8, mixed, 0xffffffffffull, 17);
  CHECK_FIELD(0x7c9, mixed, ~3ull, 18);
  CHECK_FIELD(0x7ca, ones, ~3ull, 19);

  // Firmware CSRs
  CHECK_FIELD(0x7e0, mixed, ones, 20);
  CHECK_FIELD(0x7e1, mixed, 0x7ull, 21);
  CHECK_FIELD(0x7e2, mixed, 0x7ull, 22);
  CHECK_FIELD(0x7e3, mixed, ones, 23);
  CHECK_FIELD(0x7e4, mixed, 0x3full, 24);
  CHECK_FIELD(0x7e5, mixed, ones, 25);
  CHECK_FIELD(0x7e6, ~mixed, ones, 26);
  CHECK_FIELD(0x7e7, mixed, 0x3ull, 27);

  // In guest mode the checkpoint follows every instruction: fwckptpc reads the
  // address of the reading instruction, and there is no native address
  uint64_t checkpoint_pc;
  uint64_t reader_pc;
  csr_write(0x7e8, mixed);
  asm volatile("1: csrr %0, 0x7e8\n\tla %1, 1b" : "=r"(checkpoint_pc), "=r"(reader_pc));
  check(checkpoint_pc == reader_pc, 28);
  csr_write(0x7e9, ~mixed);
  check(csr_read(0x7e9) == 1, 29);

  // Timer compare
  CHECK_FIELD(0x7d0, mixed, ones, 30);
  csr_write(0x7d0, ones);

  // Clearing the control register keeps nothing else
  csr_write(0x7c0, 0);
  check(csr_read(0x7c0) == 0, 31);
  csr_write(0x7c0, 1);
  check(trap_count == 0, 32);

  // Lock: every DBT and firmware CSR traps for guest code afterwards
  csr_set(0x7c0, 1ull << 63);
  check(trap_count == 0, 33);
  asm volatile ("csrr a0, 0x7c1" ::: "a0", "memory");
  check(trap_count == 1 && last_cause == 2, 34);
  asm volatile ("csrw 0x7e5, zero" ::: "memory");
  check(trap_count == 2 && last_cause == 2, 35);
  asm volatile ("csrr a0, 0x7c0" ::: "a0", "memory");
  check(trap_count == 3 && last_cause == 2, 36);

  // Bus-error status and the timer compare stay with M-mode
  csr_write(0x7cb, 0);
  check(csr_read(0x7cb) == 0, 37);
  csr_write(0x7d0, 12345);
  check(csr_read(0x7d0) == 12345, 38);
  csr_write(0x7d0, ones);
  check(trap_count == 3, 39);

  printf_lite("dbt_csr: %ld traps\n", (long)trap_count);
  return 0;
}
