// Profiling off, then on and locked with dbtctrl.LOCK: guest access to the DBT CSRs traps, counting
// goes on with the threshold in force, and the firmware can still read and
// write the threshold (the logging routine installs the one left in its
// mailbox and logs what it reads back).
#include "profile.h"

static volatile uint64_t illegal_traps;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == 2) {
    illegal_traps++;
    return epc + 4;
  }
  printf_lite("profile_lock: trap cause %lx epc %lx\n", cause, epc);
  exit(40);
}

// n - 1 taken back edges to the returned label, with nothing else taken
static uint64_t locked_loop(uint64_t n)
{
  uint64_t head;
  asm volatile (
    "  la %[head], 1f\n"
    "  .balign 64\n"
    "1:\n"
    "  addi %[n], %[n], -1\n"
    "  bnez %[n], 1b\n"
    : [head] "=&r"(head), [n] "+r"(n)
    :
    : "memory");
  return head;
}

// Profiling stays on after the lock, so the program's own loops raise
// records too; the loop's record is among the first few after `from`
static int find_record(uint64_t from, uint64_t address, uint64_t *index)
{
  for (int wait = 0; wait < 400 && UINT_LOG_COUNT <= from; wait++) {
  }
  uint64_t end = UINT_LOG_COUNT;
  end = end > from + 4 ? from + 4 : end;
  for (uint64_t i = from; i < end; i++) {
    if (UINT_LOG_RECORD(i)[0] == LOD_UINT_HOT && UINT_LOG_RECORD(i)[1] == address) {
      *index = i;
      return 1;
    }
  }
  return 0;
}

int main(void)
{
  firmware_setup(LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE);
  // High thresholds, so that the program's own loops, counted too once
  // profiling is on and locked, rarely raise a request that could hold off
  // the loop's
  lod_csr_write(LOD_CSR_DBTHOT, 500);

  // Profiling off: nothing is counted
  (void)locked_loop(600);
  for (int i = 0; i < 400; i++) {
    check(UINT_LOG_COUNT == 0, 48);
  }

  UINT_LOG_THRESHOLD = 300;
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_PROFILE | LOD_DBTCTRL_LOCK);

  // Guest access traps now, reads and writes alike
  asm volatile ("csrr a0, 0x7c1" ::: "a0", "memory");
  asm volatile ("csrw 0x7c1, zero" ::: "memory");
  asm volatile ("csrc 0x7c0, %0" :: "r"(LOD_DBTCTRL_LOCK) : "memory");
  check(illegal_traps == 3, 41);

  // Counting goes on under the old threshold of 500; the firmware installs 300
  uint64_t count_before = UINT_LOG_COUNT;
  uint64_t head = locked_loop(501);
  uint64_t index;
  check(find_record(count_before, head, &index), 42);
  check(UINT_LOG_RECORD(index)[3] == 300, 43);

  // The new threshold counts from 0 after the report
  uint64_t next = UINT_LOG_COUNT;
  head = locked_loop(301);
  check(find_record(next, head, &index), 44);
  check(UINT_LOG_RECORD(index)[3] == 300, 45);

  // Still locked, and the guest never changed anything
  asm volatile ("csrr a0, 0x7c0" ::: "a0", "memory");
  check(illegal_traps == 4, 46);
  check(UINT_LOG_EXCEPTION == 0, 47);
  printf_lite("profile_lock: %lu micro-interrupts\n", UINT_LOG_COUNT);
  return 0;
}
