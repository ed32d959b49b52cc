// Translation cache protection in native mode. Translated guest loads and
// stores into the range, and a translated load in S-mode whose walk meets a
// page-table entry inside the range (design-review row 12), must roll the
// region back and then fault precisely in guest mode. Native-class accesses
// of a hand-written translation may read and write the range.
#include "lib.h"
#include "native.h"
#include "supervisor.h"

#define TC_WORD   0x803ff000ul
#define TC_TABLE  0x803fe000ul
#define TEST_VA   0xc0000000ul

// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_tc_load\n"
  "xlate_tc_load:\n"
  "  ld a0, 8(a0)\n"
  "  addi a0, a0, 1\n"
  "  ret\n"
  "  .globl xlate_tc_store\n"
  "xlate_tc_store:\n"
  "  addi a1, a1, 1\n"
  "  sd a1, 16(a0)\n"
  "  ret\n"
  "  .globl xlate_tc_walk_load\n"
  "xlate_tc_walk_load:\n"
  "  ld a0, 16(a0)\n"
  "  ret\n"
  "  .globl tc_native_rw\n"
  "tc_native_rw:\n"
  "  sd a1, 32(a0)\n"
  "  ld a3, 32(a0)\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

uint64_t xlate_tc_load(uint64_t address);
void xlate_tc_store(uint64_t address, uint64_t value);
uint64_t xlate_tc_walk_load(uint64_t address);
extern char tc_native_rw[];

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t plain[8];

// The lookup cache refills one bucket at a time, so each routine is first
// called on its own, outside the range, with a pause for its refill
static void pause(void)
{
  for (volatile int wait = 0; wait < 100; wait++) {
  }
}
static volatile uint64_t traps;
static volatile uint64_t last_cause, last_epc, last_tval;
static uint64_t walk_results[4];
static int first_failure;

// Keeps going after a failed check, so the later parts still run
static void soft_check(int condition, int code)
{
  if (!condition && first_failure == 0) {
    printf_lite("tcprot_native: check %d failed\n", code);
    first_failure = code;
  }
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  traps++;
  last_cause = cause;
  last_epc = epc;
  last_tval = tval;
  if (cause == 5) {
    regs[10] = 0xdead;
  }
  return epc + 4;
}

static void expect_trap(uint64_t before, uint64_t cause, void *pc, uint64_t tval, int code)
{
  if (traps != before + 1 || last_cause != cause || last_epc != (uint64_t)pc || last_tval != tval) {
    printf_lite("tcprot_native: step %d: %lu traps, cause %lu epc %lx tval %lx\n", code,
                traps - before, last_cause, last_epc, last_tval);
    exit(code);
  }
}

static void supervisor_walks(void)
{
  for (int i = 0; i < 2; i++) {
    walk_results[i] = xlate_tc_walk_load((uint64_t)plain);
    for (volatile int wait = 0; wait < 100; wait++) {
    }
  }
  for (int i = 0; i < 4; i++) {
    walk_results[i] = xlate_tc_walk_load(TEST_VA);
  }
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  // A level-1 table inside the range, written before the range is set
  *(volatile uint64_t *)TC_TABLE = pte(0x80000000ul, PTE_LEAF);
  root[1] = pte(0x40000000ul, PTE_LEAF);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X);
  root[3] = pte(TC_TABLE, PTE_V);
  native_setup();
  for (int i = 0; i < 2; i++) {
    (void)xlate_tc_load((uint64_t)plain);
    pause();
    xlate_tc_store((uint64_t)plain, 1);
    pause();
    register uint64_t a0 asm("a0") = (uint64_t)plain;
    register uint64_t a1 asm("a1") = 7;
    register uint64_t a3 asm("a3") = 0;
    asm volatile ("call tc_native_rw" : "+r"(a0), "+r"(a1), "+r"(a3) :: "ra", "memory");
    pause();
  }
  check(traps == 0, 10);

  // Guest-class load and store in M-mode: every call faults precisely. The
  // first call after the warm ones enters the translation and rolls back;
  // the entry is not looked up again, because its faulting first
  // instruction never retires in guest mode
  for (int i = 0; i < 4; i++) {
    uint64_t before = traps;
    uint64_t value = xlate_tc_load(TC_WORD);
    expect_trap(before, 5, (void *)xlate_tc_load, TC_WORD + 8, 2);
    check(value == 0xdead + 1, 3);
  }
  for (int i = 0; i < 4; i++) {
    uint64_t before = traps;
    xlate_tc_store(TC_WORD, 0x100 + i);
    expect_trap(before, 7, (char *)xlate_tc_store + 4, TC_WORD + 16, 4);
  }

  // Native-class accesses of the translation work inside the range
  uint64_t before = traps;
  uint64_t read_back = 0;
  for (int i = 0; i < 4; i++) {
    register uint64_t a0 asm("a0") = TC_WORD;
    register uint64_t a1 asm("a1") = 0x5000 + i;
    register uint64_t a3 asm("a3") = 0;
    asm volatile ("call tc_native_rw" : "+r"(a0), "+r"(a1), "+r"(a3) :: "ra", "memory");
    read_back = a3;
  }
  printf_lite("tcprot_native: native-class pass, %lu traps\n", traps - before);
  soft_check(read_back == 0x5003, 5);
  soft_check(traps - before <= 4, 6);

  // S-mode: the walk of a translated load meets the table in the range
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  before = traps;
  enter_supervisor(supervisor_walks);
  csr_write(satp, 0);
  asm volatile ("sfence.vma" ::: "memory");
  native_off();
  soft_check(traps == before + 4, 7);
  soft_check(last_cause == 5 && last_epc == (uint64_t)xlate_tc_walk_load && last_tval == TEST_VA + 16, 8);
  for (int i = 0; i < 4; i++) {
    soft_check(walk_results[i] == 0xdead, 9);
  }
  printf_lite("tcprot_native: %lu traps\n", traps);
  return first_failure;
}
