// Sv39 from S-mode and U-mode with page tables built here: leaf permissions,
// A and D bits, SUM, MXR, invalid entries and SFENCE.VMA after a remap
#include "lib.h"

#define PTE_V 0x001
#define PTE_R 0x002
#define PTE_W 0x004
#define PTE_X 0x008
#define PTE_U 0x010
#define PTE_G 0x020
#define PTE_A 0x040
#define PTE_D 0x080

#define TEST_VA   0xc0000000ul
#define USER_VA   0x100000000ul
#define PAGE      4096
#define PAGES     9

static uint64_t root[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_user[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_user[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_main[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint8_t pages[PAGES][PAGE] __attribute__((aligned(PAGE))) IN_IMAGE;

static volatile uint64_t fault_count;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;

extern char user_page[];
extern char user_entry[];

// User code on a page of its own, mapped with U set at USER_VA
asm(
  "  .section .text.user, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl user_page\n"
  "user_page:\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .globl user_entry\n"
  "user_entry:\n"
  "  ld a1, 0(a0)\n"
  "  addi a1, a1, 1\n"
  "  sd a1, 8(a0)\n"
  "  ld a2, 0(a3)\n"
  "  ecall\n"
  "  .option pop\n"
  "  .balign 4096\n"
  "  .text\n");

static uint64_t pte(uint64_t physical, uint64_t flags)
{
  return ((physical >> 12) << 10) | flags;
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  fault_count++;
  last_cause = cause;
  last_tval = tval;
  regs[12] = 0xfa0 + cause;
  if (cause == 8 || cause == 9 || cause == 12) {
    // ECALL from U or S, or a fetch fault: back to M, at the return address
    csr_set(mstatus, MSTATUS_MPP);
    return regs[1];
  }
  if (epc >= USER_VA) {
    return epc + 4;
  }
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

static void enter_mode(uint64_t mode, uint64_t pc, uint64_t a0, uint64_t a3)
{
  asm volatile (
    "  csrr t0, mstatus\n"
    "  li t1, %[mpp_mask]\n"
    "  not t1, t1\n"
    "  and t0, t0, t1\n"
    "  or t0, t0, %[mpp]\n"
    "  csrw mstatus, t0\n"
    "  csrw mepc, %[pc]\n"
    "  mv a0, %[a0]\n"
    "  mv a3, %[a3]\n"
    "  la ra, 1f\n"
    "  mret\n"
    "1:\n"
    :: [mpp] "r"(mode << 11), [pc] "r"(pc), [a0] "r"(a0), [a3] "r"(a3),
       [mpp_mask] "i"(MSTATUS_MPP)
    : "t0", "t1", "ra", "a0", "a1", "a2", "a3", "memory");
}

static uint64_t probe_load(uint64_t address)
{
  uint64_t value;
  asm volatile ("li a2, 0; ld a2, 0(%1); mv %0, a2" : "=r"(value) : "r"(address) : "a2", "memory");
  return value;
}

static uint64_t probe_store(uint64_t address, uint64_t data)
{
  uint64_t value;
  asm volatile ("li a2, 0; sd %2, 0(%1); mv %0, a2" : "=r"(value) : "r"(address), "r"(data) : "a2", "memory");
  return value;
}

// Runs in S-mode with translation on; results go to the results array
static uint64_t results[24];

static void supervisor_body(void)
{
  uint64_t *r = results;
  *r++ = probe_store(TEST_VA + 0 * PAGE, 0x1111);
  *r++ = probe_load(TEST_VA + 0 * PAGE);
  *r++ = probe_store(TEST_VA + 1 * PAGE, 0x2222);
  *r++ = probe_load(TEST_VA + 1 * PAGE);
  *r++ = probe_load(TEST_VA + 2 * PAGE);
  *r++ = probe_load(TEST_VA + 3 * PAGE);
  *r++ = probe_store(TEST_VA + 3 * PAGE, 0x3333);
  *r++ = probe_load(TEST_VA + 4 * PAGE);
  csr_set(sstatus, MSTATUS_SUM);
  *r++ = probe_load(TEST_VA + 4 * PAGE);
  csr_clear(sstatus, MSTATUS_SUM);
  *r++ = probe_load(TEST_VA + 5 * PAGE);
  csr_set(sstatus, MSTATUS_MXR);
  *r++ = probe_load(TEST_VA + 5 * PAGE);
  csr_clear(sstatus, MSTATUS_MXR);
  *r++ = probe_load(TEST_VA + 6 * PAGE);
  *r++ = probe_load(TEST_VA + 7 * PAGE);

  // Remap page 7 onto page 8's frame
  level0_test[7] = pte((uint64_t)pages[8], PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
  asm volatile ("sfence.vma" ::: "memory");
  *r++ = probe_load(TEST_VA + 7 * PAGE);
  asm volatile ("ecall" ::: "memory");
}

static void supervisor_entry(void)
{
  supervisor_body();
}

int main(void)
{
  for (int i = 0; i < PAGES; i++) {
    *(uint64_t *)pages[i] = 0x100 + i;
  }

  // Device gigapage, program megapage, test pages and the user page
  root[1] = pte(0x40000000ul, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D | PTE_G);
  root[2] = pte((uint64_t)level1_main, PTE_V);
  for (int i = 0; i < 4; i++) {
    level1_main[i] = pte(0x80000000ul + (uint64_t)i * 0x200000, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | PTE_G);
  }
  root[3] = pte((uint64_t)level1_test, PTE_V);
  level1_test[0] = pte((uint64_t)level0_test, PTE_V);
  level0_test[0] = pte((uint64_t)pages[0], PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
  level0_test[1] = pte((uint64_t)pages[1], PTE_V | PTE_R | PTE_A);
  level0_test[2] = pte((uint64_t)pages[2], PTE_V | PTE_R | PTE_W);
  level0_test[3] = pte((uint64_t)pages[3], PTE_V | PTE_R | PTE_W | PTE_A);
  level0_test[4] = pte((uint64_t)pages[4], PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D);
  level0_test[5] = pte((uint64_t)pages[5], PTE_V | PTE_X | PTE_A);
  level0_test[6] = pte((uint64_t)pages[6], PTE_R | PTE_W | PTE_A | PTE_D);
  level0_test[7] = pte((uint64_t)pages[7], PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
  root[4] = pte((uint64_t)level1_user, PTE_V);
  level1_user[0] = pte((uint64_t)level0_user, PTE_V);
  level0_user[0] = pte((uint64_t)user_page, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A);

  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  enter_mode(1, (uint64_t)supervisor_entry, 0, 0);
  uint64_t expected[14] = {0, 0x1111, 0xfaf, 0x101, 0xfad, 0x103, 0xfaf, 0xfad, 0x104, 0xfad, 0x105, 0xfad, 0x107, 0x108};
  for (int i = 0; i < 14; i++) {
    if (results[i] != expected[i]) {
      printf_lite("vm: probe %d gave %lx, expected %lx\n", i, results[i], expected[i]);
      exit(2 + i);
    }
  }
  check(*(uint64_t *)pages[0] == 0x1111, 20);
  check(*(uint64_t *)pages[1] == 0x101, 21);

  // User mode: a load from its own U page works, a store to a U page works,
  // and a load from a supervisor page faults
  enter_mode(0, USER_VA + (uint64_t)(user_entry - user_page), TEST_VA + 4 * PAGE, TEST_VA);
  check(*(uint64_t *)(pages[4] + 8) == 0x105, 22);
  check(last_cause == 8, 23);

  // The instruction fetch of a page without X faults
  level0_user[0] = pte((uint64_t)user_page, PTE_V | PTE_R | PTE_U | PTE_A);
  asm volatile ("sfence.vma" ::: "memory");
  uint64_t before = fault_count;
  enter_mode(0, USER_VA, 0, 0);
  check(fault_count > before, 24);
  printf_lite("vm: %d faults\n", (int)fault_count);
  return 0;
}
