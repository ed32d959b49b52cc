// Synchronous traps: ECALL, EBREAK, illegal instructions, misaligned and access
// faults, and delegation of U-mode ECALLs and faults to S-mode. A store to an
// unmapped device address is left out: its bus error is reported as an
// interrupt, which the reference does not model.
#include "lib.h"

#define UNMAPPED_DEVICE 0x20000000ul

static volatile uint64_t trap_count;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static volatile uint64_t supervisor_count;
static volatile uint64_t data[4] __attribute__((aligned(64))) = {1, 2, 3, 4};

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  trap_count++;
  last_cause = cause;
  last_tval = tval;
  // A marker in a0 so the register writes around the trap are compared too
  regs[10] = cause * 0x100 + (tval & 0xff);
  // Every machine trap of this test resumes in M-mode
  csr_set(mstatus, MSTATUS_MPP);
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

uint64_t handle_strap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  supervisor_count++;
  last_cause = cause;
  last_tval = tval;
  regs[10] = 0x5000 + cause;
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

static void user_code(void)
{
  asm volatile ("li a0, 1; ecall" ::: "a0", "memory");
  asm volatile ("li a0, 2; .word 0x0000000b" ::: "a0", "memory");
  asm volatile ("csrr a0, mstatus" ::: "a0", "memory");
  asm volatile ("ld a0, 1(%0)" :: "r"(data) : "a0", "memory");
  asm volatile ("li a0, 3; ebreak" ::: "a0", "memory");
}

// Runs fn in mode mpp; it comes back to M-mode through the EBREAK at its end
static void run_in_mode(void (*fn)(void), uint64_t mpp)
{
  asm volatile (
    "  csrr t0, mstatus\n"
    "  li t1, %2\n"
    "  not t1, t1\n"
    "  and t0, t0, t1\n"
    "  or t0, t0, %1\n"
    "  csrw mstatus, t0\n"
    "  la t0, 1f\n"
    "  csrw mepc, %0\n"
    "  mv ra, t0\n"
    "  mret\n"
    "1:\n"
    :: "r"(fn), "r"(mpp << 11), "i"(MSTATUS_MPP) : "t0", "t1", "ra", "memory");
}

int main(void)
{
  uint64_t expected = 0;
  asm volatile ("ecall" ::: "memory");
  check(last_cause == 11, 2);
  asm volatile ("ebreak" ::: "memory");
  check(last_cause == 3, 3);
  asm volatile (".word 0xffffffff" ::: "memory");
  check(last_cause == 2 && last_tval == 0xffffffff, 4);
  asm volatile ("csrw 0x7ff, x0" ::: "memory");
  check(last_cause == 2, 5);
  asm volatile ("ld a0, 3(%0)" :: "r"(data) : "a0", "memory");
  check(last_cause == 4 && last_tval == (uint64_t)data + 3, 6);
  asm volatile ("sw a0, 2(%0)" :: "r"(data) : "a0", "memory");
  check(last_cause == 6, 7);
  asm volatile ("lh a0, 1(%0)" :: "r"(data) : "a0", "memory");
  check(last_cause == 4, 8);
  asm volatile ("ld a0, 0(%0)" :: "r"(UNMAPPED_DEVICE) : "a0", "memory");
  check(last_cause == 5 && last_tval == UNMAPPED_DEVICE, 9);
  // A jump to an unaligned target is caught at the jump with C enabled only
  // for odd addresses, so it is left out here.
  expected = trap_count;
  check(expected == 8, 11);
  expected++;

  // Delegate U-mode ECALL, illegal instruction and load misaligned to S
  csr_write(stvec, strap_entry);
  csr_write(sscratch, csr_read(mscratch) - 1024);
  csr_write(medeleg, (1 << 8) | (1 << 2) | (1 << 4));
  run_in_mode(user_code, 0);
  printf_lite("traps: %d machine, %d supervisor\n", (int)trap_count, (int)supervisor_count);
  check(supervisor_count == 4, 12);
  check(trap_count == expected, 13);
  return 0;
}
