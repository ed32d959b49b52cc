// Code-modification micro-interrupts in guest mode. Guest stores in S-mode,
// under an Sv39 identity map, write pages whose bit is set in the
// translated-page bitmap: a plain store, a store paired behind an ALU
// instruction, an AMO and an SC. Each must enter the firmware at the store,
// before the store is performed, with the store's address; the firmware
// clears the page's bit and the store then completes once. A store to a page
// without the bit raises nothing. Last, the same in M-mode without
// translation.
#include "profile.h"
#include "supervisor.h"

#define BITMAP 0x80600000ul
#define PAGES 6

static uint64_t root[512] __attribute__((aligned(4096)));
static uint64_t pages[PAGES][512] __attribute__((aligned(4096)));
static uint64_t seen;
static volatile int failed_step;

extern char store_plain[], store_paired[], store_amo[], store_conditional[], store_clear[];
extern char store_machine[];

static void set_bit(void *page)
{
  uint64_t ppn = (uint64_t)page >> 12;
  volatile uint8_t *byte = (volatile uint8_t *)(BITMAP + (ppn >> 3));
  *byte |= (uint8_t)(1u << (ppn & 7));
}

static int bit_of(void *page)
{
  uint64_t ppn = (uint64_t)page >> 12;
  volatile uint8_t *byte = (volatile uint8_t *)(BITMAP + (ppn >> 3));
  return (*byte >> (ppn & 7)) & 1;
}

static void fail(int step)
{
  failed_step = step;
  asm volatile ("ecall");
}

static void expect_record(void *address, char *pc, uint64_t old, int step)
{
  if (!log_wait(seen)) {
    fail(step);
  }
  volatile uint64_t *record = UINT_LOG_RECORD(seen);
  if (record[0] != LOD_UINT_CODE_MODIFIED || record[1] != (uint64_t)address
      || record[2] != (uint64_t)pc || record[4] != old || (record[5] & 1) != 0) {
    fail(step + 100);
  }
  seen++;
}

static void supervisor_main(void)
{
  uint64_t *a = pages[0];
  uint64_t *b = pages[1];
  uint64_t *c = pages[2];
  uint64_t *d = pages[3];
  uint64_t *e = pages[4];

  // Plain store, then a second store to the same page with the bit cleared
  asm volatile (
    "  .globl store_plain\n"
    "store_plain:\n"
    "  sd %[v], 0(%[p])\n"
    :: [v] "r"(0x1111ul), [p] "r"(a) : "memory");
  expect_record(a, store_plain, 0xa0, 2);
  if (a[0] != 0x1111) {
    fail(3);
  }
  a[1] = 0x2222;
  if (UINT_LOG_COUNT != seen) {
    fail(4);
  }

  // Store second in a pair: the ALU instruction ahead of it retires once
  uint64_t counter = 10;
  asm volatile (
    "  addi %[n], %[n], 5\n"
    "  .globl store_paired\n"
    "store_paired:\n"
    "  sw %[v], 8(%[p])\n"
    : [n] "+r"(counter) : [v] "r"(0x3333ul), [p] "r"(b) : "memory");
  expect_record(&b[1], store_paired, 0xa2, 5);
  if (counter != 15 || (uint32_t)b[1] != 0x3333) {
    fail(6);
  }

  // AMO
  uint64_t before;
  asm volatile (
    "  .globl store_amo\n"
    "store_amo:\n"
    "  amoadd.d %[old], %[v], (%[p])\n"
    : [old] "=r"(before) : [v] "r"(0x10ul), [p] "r"(c) : "memory");
  expect_record(c, store_amo, 0xa2, 7);
  if (before != 0xa2 || c[0] != 0xb2) {
    fail(8);
  }

  // SC; the reservation may be lost to the firmware entry, so the sequence
  // retries as software must
  uint64_t status = 1;
  for (int i = 0; i < 4 && status != 0; i++) {
    uint64_t loaded;
    asm volatile (
      "  lr.d %[l], (%[p])\n"
      "  addi %[l], %[l], 1\n"
      "  .globl store_conditional\n"
      "store_conditional:\n"
      "  sc.d %[s], %[l], (%[p])\n"
      : [l] "=&r"(loaded), [s] "=&r"(status) : [p] "r"(d) : "memory");
  }
  expect_record(d, store_conditional, 0xa3, 9);
  if (status != 0 || d[0] != 0xa4) {
    fail(10);
  }

  // A page without the bit
  asm volatile (
    "  .globl store_clear\n"
    "store_clear:\n"
    "  sd %[v], 0(%[p])\n"
    :: [v] "r"(0x4444ul), [p] "r"(e) : "memory");
  (void)log_wait(seen);
  if (UINT_LOG_COUNT != seen || e[0] != 0x4444) {
    fail(11);
  }
  asm volatile ("ecall");
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("codemod_guest: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(50);
}

int main(void)
{
  for (int i = 0; i < PAGES; i++) {
    pages[i][0] = 0xa0 + i;
    pages[i][1] = 0xa0 + i + 1;
  }
  for (int i = 0; i < 4; i++) {
    set_bit(pages[i]);
  }
  set_bit(pages[5]);

  // Identity map: device gigapage and the main-memory gigapage
  root[1] = pte(0x40000000ul, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
  root[2] = pte(0x80000000ul, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D);
  asm volatile ("fence" ::: "memory");
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  lod_csr_write(LOD_CSR_DBTBITMAP, BITMAP);
  firmware_setup(LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE);
  enter_supervisor(supervisor_main);
  if (failed_step != 0) {
    printf_lite("codemod_guest: step %d, %lu records\n", failed_step, UINT_LOG_COUNT);
    exit(failed_step > 100 ? 3 : 2);
  }
  check(!bit_of(pages[0]) && !bit_of(pages[3]) && bit_of(pages[5]), 12);
  check(UINT_LOG_EXCEPTION == 0, 13);

  // M-mode, no translation: the bitmap still names the page
  asm volatile (
    "  .globl store_machine\n"
    "store_machine:\n"
    "  sd %[v], 0(%[p])\n"
    :: [v] "r"(0x5555ul), [p] "r"(pages[5]) : "memory");
  if (!log_wait(seen)) {
    printf_lite("codemod_guest: no record for the M-mode store\n");
    exit(30);
  }
  check(UINT_LOG_RECORD(seen)[2] == (uint64_t)store_machine && pages[5][0] == 0x5555, 31);
  lod_csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST);
  printf_lite("codemod_guest: %lu records\n", UINT_LOG_COUNT);
  return 0;
}
