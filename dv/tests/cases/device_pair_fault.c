// Device counter loads paired with an instruction that traps, in either place of the pair
#include "lib.h"

#define ROUNDS 8
#define BAD_ADDRESS (1ul << 40)
#define BUS_ERROR_ADDRESS 0x50000000ul

// Each case runs one device load of the counter at a0 beside an instruction
// that traps, and returns what the load wrote. a1 is an aligned doubleword of
// memory, a2 an address above the physical range and a3 a device address
// that the bus answers with an error, so that fault comes late, after the
// read of the older load has returned. The jump ahead of each
// pair starts a new bundle, so the two instructions are decoded together.
#define PAIR(name, first, second)   \
  "  .globl " #name "\n"            \
  #name ":\n"                       \
  "  li t1, -1\n"                   \
  "  j 1f\n"                        \
  "1:\n"                            \
  "  " first "\n"                   \
  "  .globl " #name "_second\n"     \
  #name "_second:\n"                \
  "  " second "\n"                  \
  "  mv a0, t1\n"                   \
  "  ret\n"

asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 64\n"
  PAIR(pair_illegal, "ld t1, 0(a0)", ".word 0xfe000033")
  PAIR(pair_load_misaligned, "ld t1, 0(a0)", "ld t3, 1(a1)")
  PAIR(pair_load_access, "ld t1, 0(a0)", "ld t3, 0(a2)")
  PAIR(pair_store_misaligned, "ld t1, 0(a0)", "sd t4, 1(a1)")
  PAIR(pair_store_access, "ld t1, 0(a0)", "sd t4, 0(a2)")
  PAIR(pair_ecall, "ld t1, 0(a0)", "ecall")
  PAIR(pair_ebreak, "ld t1, 0(a0)", "ebreak")
  PAIR(pair_bus_error, "ld t1, 0(a0)", "ld t3, 0(a3)")
  PAIR(first_load_misaligned, "ld t3, 1(a1)", "ld t1, 0(a0)")
  PAIR(first_load_access, "ld t3, 0(a2)", "ld t1, 0(a0)")
  PAIR(first_bus_error, "ld t3, 0(a3)", "ld t1, 0(a0)")
  "  .option pop\n");

typedef uint64_t (*pair_t)(uint64_t device, volatile uint64_t *memory, uint64_t bad, uint64_t bus_error);

#define DECLARE(name) uint64_t name(uint64_t, volatile uint64_t *, uint64_t, uint64_t); extern char name##_second[]
DECLARE(pair_illegal);
DECLARE(pair_load_misaligned);
DECLARE(pair_load_access);
DECLARE(pair_store_misaligned);
DECLARE(pair_store_access);
DECLARE(pair_ecall);
DECLARE(pair_ebreak);
DECLARE(pair_bus_error);
DECLARE(first_load_misaligned);
DECLARE(first_load_access);
DECLARE(first_bus_error);

enum { TVAL_ANY, TVAL_MISALIGNED, TVAL_BAD, TVAL_BUS_ERROR };

struct pair_case {
  const char *name;
  pair_t run;
  char *second;
  // The trap is on the second instruction, or on the first
  int on_second;
  uint64_t cause;
  int tval;
};

static volatile uint64_t memory_word[2] __attribute__((aligned(16))) = {5, 6};
static volatile uint64_t trap_count;
static volatile uint64_t trap_cause;
static volatile uint64_t trap_epc;
static volatile uint64_t trap_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  trap_count++;
  trap_cause = cause;
  trap_epc = epc;
  trap_tval = tval;
  if (cause >> 63) {
    printf_lite("device_pair_fault: interrupt %lx at %lx\n", cause, epc);
    exit(90);
  }
  return epc + 4;
}

int main(void)
{
  const struct pair_case cases[] = {
    {"illegal second", pair_illegal, pair_illegal_second, 1, 2, TVAL_ANY},
    {"misaligned load second", pair_load_misaligned, pair_load_misaligned_second, 1, 4, TVAL_MISALIGNED},
    {"load access fault second", pair_load_access, pair_load_access_second, 1, 5, TVAL_BAD},
    {"misaligned store second", pair_store_misaligned, pair_store_misaligned_second, 1, 6, TVAL_MISALIGNED},
    {"store access fault second", pair_store_access, pair_store_access_second, 1, 7, TVAL_BAD},
    {"ecall second", pair_ecall, pair_ecall_second, 1, 11, TVAL_ANY},
    {"ebreak second", pair_ebreak, pair_ebreak_second, 1, 3, TVAL_ANY},
    {"bus error second", pair_bus_error, pair_bus_error_second, 1, 5, TVAL_BUS_ERROR},
    {"misaligned load first", first_load_misaligned, first_load_misaligned_second, 0, 4, TVAL_MISALIGNED},
    {"load access fault first", first_load_access, first_load_access_second, 0, 5, TVAL_BAD},
    {"bus error first", first_bus_error, first_bus_error_second, 0, 5, TVAL_BUS_ERROR},
  };
  const int count = sizeof(cases) / sizeof(cases[0]);
  int failed = 0;

  for (int round = 0; round < ROUNDS; round++) {
    for (int i = 0; i < count; i++) {
      const struct pair_case *c = &cases[i];
      uint64_t epc = (uint64_t)c->second - (c->on_second ? 0 : 4);
      uint64_t tval = c->tval == TVAL_MISALIGNED ? (uint64_t)memory_word + 1
                      : c->tval == TVAL_BAD ? BAD_ADDRESS : BUS_ERROR_ADDRESS;
      uint64_t traps = trap_count;
      uint64_t before = dev_read(DEV_COUNTER);
      uint64_t value = c->run(DEV_COUNTER, memory_word, BAD_ADDRESS, BUS_ERROR_ADDRESS);
      uint64_t after = dev_read(DEV_COUNTER);

      // One trap at the faulting instruction, and the load performed once
      int good = trap_count == traps + 1 && trap_cause == c->cause && trap_epc == epc
                 && (c->tval == TVAL_ANY || trap_tval == tval)
                 && value == before + 1 && after == before + 2;
      if (!good) {
        if (failed++ < 12) {
          printf_lite("device_pair_fault: %s, round %d: %lu traps, cause %lu at %lx tval %lx, "
                      "load %lu, counter %lu after %lu\n", c->name, round, trap_count - traps,
                      trap_cause, trap_epc, trap_tval, value, after, before);
        }
      }
    }
  }
  check(memory_word[0] == 5 && memory_word[1] == 6, 3);
  printf_lite("device_pair_fault: %d cases, %d rounds, %d failed\n", count, ROUNDS, failed);
  check(failed == 0, 2);
  return 0;
}
