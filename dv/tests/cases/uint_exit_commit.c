// Hot-target micro-interrupt taken at the EXIT commit point of a translated function
#include "uint_resume.h"

// The guest version adds 1 to a3 and the translation adds 2, so a3 shows
// which one ran. The instruction at the return address adds 16, so a
// micro-interrupt taken after it shows too.
asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl exit_function\n"
  "exit_function:\n"
  "  addi a0, a0, 3\n"
  "  slli a1, a0, 2\n"
  "  add a0, a0, a1\n"
  "  addi a3, a3, 1\n"
  "  ret\n");

extern char exit_function[], exit_return[];

#define WARM_CALLS 8

// With threshold 1 the call is the first counted transfer, and the EXIT is
// the first commit point after it
static uint64_t __attribute__((noinline, noclone)) call_function(uint64_t value, uint64_t threshold,
                                                                 uint64_t *marker)
{
  register uint64_t a0 asm("a0") = value;
  register uint64_t a2 asm("a2") = threshold;
  register uint64_t a3 asm("a3") = 0;
  asm volatile (
    "  csrw 0x7c1, a2\n"
    "  jal ra, exit_function\n"
    "  .globl exit_return\n"
    "exit_return:\n"
    "  addi a3, a3, 16\n"
    : "+r"(a0), "+r"(a2), "+r"(a3)
    :
    : "ra", "a1", "memory");
  *marker = a3;
  return a0;
}

int main(void)
{
  int failures = 0;
  uint64_t marker;
  uint64_t value = 5;

  uint_resume_setup();
  mailbox_clear();

  // Warm-up: the lookup entry is installed and the later calls run natively
  for (int i = 0; i < WARM_CALLS; i++) {
    value = call_function(value & 0xffff, 0, &marker);
  }
  if (MAILBOX_COUNT != 0 || marker != 18) {
    failures++;
    printf_lite("uint_exit_commit: warm-up: %lu entries, last call a3 %lx, not the translation's 18\n",
                MAILBOX_COUNT, marker);
  }

  // Checked call
  uint64_t argument = value & 0xffff;
  uint64_t result = call_function(argument, 1, &marker);
  volatile uint64_t *record = RECORD(0);
  uint64_t expected = (argument + 3) * 5;

  int once = MAILBOX_COUNT == 1 && record[RECORD_CAUSE] == 1 && record[RECORD_ADDRESS] == (uint64_t)exit_function;
  int at_exit = record[RECORD_RESUME_PC] == (uint64_t)exit_return
                && record[RECORD_MODE] == ((uint64_t)PRIV_M << LOD_FWRESUMEMODE_PRIV_SHIFT)
                && record[RECORD_MODE_AFTER] == record[RECORD_MODE];
  int checkpoint = record[RECORD_CHECKPOINT_PC] == (uint64_t)exit_return
                   && record[RECORD_CHECKPOINT_NATIVE] == 1;
  int retired = record[RECORD_A3] == 2 && record[RECORD_A0] == expected
                && record[RECORD_RA] == (uint64_t)exit_return;
  int resumed = result == expected && marker == 18 && trap_count == 0;

  if (!(once && at_exit && checkpoint && retired && resumed)) {
    failures++;
    printf_lite("uint_exit_commit: %lu entries, cause %lu address %lx (function %lx)\n", MAILBOX_COUNT,
                record[RECORD_CAUSE], record[RECORD_ADDRESS], (uint64_t)exit_function);
    printf_lite("  resume pc %lx mode %lx, checkpoint pc %lx native %lx; exit target %lx, mode %lx expected\n",
                record[RECORD_RESUME_PC], record[RECORD_MODE], record[RECORD_CHECKPOINT_PC],
                record[RECORD_CHECKPOINT_NATIVE], (uint64_t)exit_return,
                (uint64_t)PRIV_M << LOD_FWRESUMEMODE_PRIV_SHIFT);
    printf_lite("  at entry a3 %lx a0 %lx ra %lx; after the return a3 %lx a0 %lx; expected a3 2, then 18, a0 %lx\n",
                record[RECORD_A3], record[RECORD_A0], record[RECORD_RA], marker, result, expected);
    print_traps();
  }

  if (MAILBOX_EXCEPTIONS != 0) {
    failures++;
    printf_lite("uint_exit_commit: %lu firmware exceptions, last cause %lu at %lx\n", MAILBOX_EXCEPTIONS,
                MAILBOX_EXC_CAUSE, MAILBOX_EXC_PC);
  }
  native_off();
  printf_lite("uint_exit_commit: %d failed\n", failures);
  return failures ? 2 : 0;
}
