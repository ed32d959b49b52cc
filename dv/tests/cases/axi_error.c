// Bus errors on refills: the memory model answers SLVERR for one 256-byte
// range, so a load miss there and a fetch there are precise access faults
#include "lib.h"

#define ERROR_BASE 0x80800000ul
#define DECODE_ERROR_DEVICE 0x40000800ul

static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static volatile uint64_t last_epc;
static volatile uint64_t fault_count;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  fault_count++;
  last_cause = cause;
  last_tval = tval;
  last_epc = epc;
  if (cause == 1) {
    return regs[1];
  }
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

int main(void)
{
  uint64_t value;

  // A load miss whose refill fails; the younger write of its destination
  // must not be lost and nothing younger may retire before the fault
  asm volatile (
    "  li %0, 11\n"
    "  ld %0, 0(%1)\n"
    "  li %0, 22\n"
    : "=&r"(value) : "r"(ERROR_BASE) : "memory");
  check(last_cause == 5 && last_tval == ERROR_BASE, 2);
  check(value == 22 && fault_count == 1, 3);

  // The same line again, from the other half of the line
  asm volatile ("lw %0, 36(%1)" : "=r"(value) : "r"(ERROR_BASE) : "memory");
  check(last_cause == 5 && last_tval == ERROR_BASE + 36, 4);

  // Fetch from the range
  asm volatile ("jalr ra, 0x80(%0)" :: "r"(ERROR_BASE) : "ra", "memory");
  check(last_cause == 1, 5);

  // Device read answered with DECERR by the model's reserved device range
  asm volatile ("ld %0, 0(%1)" : "=r"(value) : "r"(DECODE_ERROR_DEVICE) : "memory");
  check(last_cause == 5 && last_tval == DECODE_ERROR_DEVICE, 6);

  // Memory next to the range still works
  volatile uint64_t *next = (volatile uint64_t *)(ERROR_BASE + 0x100);
  *next = 0x1234;
  check(*next == 0x1234, 7);
  printf_lite("axi_error: %lu faults\n", fault_count);
  return 0;
}
