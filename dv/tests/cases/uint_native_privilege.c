// Micro-interrupt inside a region, resumed in native mode at the privilege the firmware writes
#include "uint_resume.h"

// Guest versions; a3 counts 1 here and 2 in the translations
asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl privilege_exit\n"
  "privilege_exit:\n"
  "  addi a3, a3, 1\n"
  "  .globl privilege_exit_next\n"
  "privilege_exit_next:\n"
  "  j probe_start\n"
  "  .balign 64\n"
  "  .globl privilege_rollback\n"
  "privilege_rollback:\n"
  "  addi a3, a3, 1\n"
  "  .globl privilege_rollback_next\n"
  "privilege_rollback_next:\n"
  "  j probe_start\n");

extern char privilege_exit[], privilege_exit_next[], privilege_rollback[], privilege_rollback_next[];

#define EXIT_NATIVE     0x80380000ul
#define ROLLBACK_NATIVE 0x80380100ul
#define ROUTINE_BYTES   0x100ul
#define WARM_ROUNDS     6

struct resume_case {
  int rollback;
  int rewrite;
  uint64_t resumed;
};

static const struct resume_case cases[] = {
  {0, 0, PRIV_M},
  {0, 1, PRIV_S},
  {0, 1, PRIV_U},
  {1, 1, PRIV_S},
  {1, 1, PRIV_U},
};

static const char *names[4] = {"U", "S", "2", "M"};

// Jumps to the region from M-mode; the probe's ECALL comes back here. With
// threshold 1 the jump is the first counted transfer, and the region's first
// commit point is the first one after it.
static void __attribute__((noinline, noclone)) run_region(void *entry, uint64_t threshold)
{
  trap_count = 0;
  register uint64_t target asm("a0") = (uint64_t)entry;
  register uint64_t hot asm("a2") = threshold;
  register uint64_t marker asm("a3") = 0;
  asm volatile (
    "  la t0, 1f\n"
    "  la t1, caller_pc\n"
    "  sd t0, 0(t1)\n"
    "  la t1, caller_sp\n"
    "  sd sp, 0(t1)\n"
    "  csrw 0x7c1, %[hot]\n"
    "  jalr ra, 0(%[target])\n"
    "1:\n"
    "  la t0, caller_sp\n"
    "  ld sp, 0(t0)\n"
    : [target] "+r"(target), [hot] "+r"(hot), "+r"(marker)
    :
    : "ra", "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a1", "a4", "a5", "a6", "a7",
      "s0", "s1", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11", "memory");
}

int main(void)
{
  int failures = 0;
  int count = sizeof(cases) / sizeof(cases[0]);

  uint_resume_setup();
  mailbox_clear();

  // Warm-up in M-mode, without micro-interrupts
  for (int i = 0; i < WARM_ROUNDS; i++) {
    run_region(privilege_exit, 0);
    run_region(privilege_rollback, 0);
  }
  struct trap_record expected[3];
  if (MAILBOX_COUNT != 0 || !traps_are(expected, expected_traps(PRIV_M, expected))) {
    failures++;
    printf_lite("uint_native_privilege: warm-up: %lu entries, probe at %s\n", MAILBOX_COUNT, privilege_seen());
    print_traps();
  }

  for (int i = 0; i < count; i++) {
    const struct resume_case *c = &cases[i];
    char *entry = c->rollback ? privilege_rollback : privilege_exit;
    char *next = c->rollback ? privilege_rollback_next : privilege_exit_next;
    uint64_t native = c->rollback ? ROLLBACK_NATIVE : EXIT_NATIVE;
    uint64_t interrupted = LOD_FWRESUMEMODE_NATIVE | ((uint64_t)PRIV_M << LOD_FWRESUMEMODE_PRIV_SHIFT);
    uint64_t written = LOD_FWRESUMEMODE_NATIVE | (c->resumed << LOD_FWRESUMEMODE_PRIV_SHIFT);

    mailbox_clear();
    MAILBOX_REWRITE = c->rewrite;
    MAILBOX_MODE = written;
    run_region(entry, 1);

    // One entry at the region's first commit point, resuming at the next bundle
    volatile uint64_t *record = RECORD(0);
    uint64_t resume = record[RECORD_RESUME_PC];
    int entered = MAILBOX_COUNT == 1 && record[RECORD_CAUSE] == 1 && record[RECORD_ADDRESS] == (uint64_t)entry;
    int placed = resume > native && resume < native + ROUTINE_BYTES && (resume & 3) == 0
                 && record[RECORD_MODE] == interrupted;
    int checkpoint = record[RECORD_CHECKPOINT_PC] == (uint64_t)next
                     && record[RECORD_CHECKPOINT_NATIVE] == resume && record[RECORD_A3] == 2;
    int readback = record[RECORD_MODE_AFTER] == written;
    int resumed = traps_are(expected, expected_traps(c->resumed, expected));

    if (!(entered && placed && checkpoint && readback && resumed)) {
      failures++;
      printf_lite("uint_native_privilege: case %d (%s) resumed at %s, expected %s\n", i,
                  c->rollback ? "rollback" : "exit", privilege_seen(), names[c->resumed]);
      printf_lite("  %lu entries, cause %lu address %lx, resume pc %lx mode %lx (%lx after), checkpoint %lx %lx, "
                  "a3 %lx\n", MAILBOX_COUNT, record[RECORD_CAUSE], record[RECORD_ADDRESS], resume,
                  record[RECORD_MODE], record[RECORD_MODE_AFTER], record[RECORD_CHECKPOINT_PC],
                  record[RECORD_CHECKPOINT_NATIVE], record[RECORD_A3]);
      print_traps();
    }
    if (MAILBOX_EXCEPTIONS != 0) {
      failures++;
      printf_lite("uint_native_privilege: case %d: %lu firmware exceptions, last cause %lu at %lx\n", i,
                  MAILBOX_EXCEPTIONS, MAILBOX_EXC_CAUSE, MAILBOX_EXC_PC);
    }
  }

  native_off();
  printf_lite("uint_native_privilege: %d cases, %d failed\n", count, failures);
  return failures ? 2 : 0;
}
