// A strided load in S-mode and then in U-mode under Sv39, over four virtual
// pages that map to data pages 2, 0, 3, 1 in S-mode and 6, 4, 7, 5 in U-mode.
// A request that went past the end of a virtual page in physical terms would
// read the physically next page before any load reached it, or a guard page,
// and the bench fails both. Each new page restarts the requests at its line 4.
#define PF_DATA_PAGES 8
#include "supervisor.h"
#include "prefetch_stream.h"

#define TEST_VA  0xc0000000ul
#define PAGES    4
#define STRIDE   64
#define LOADS    (PAGES * PAGE / STRIDE)

static const int frame_of_page[PAGES] = {2, 0, 3, 1};

static uint64_t root_supervisor[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_supervisor[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_supervisor[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t root_user[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_user[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_user[512] __attribute__((aligned(PAGE))) IN_IMAGE;

static volatile uint64_t stream_sum;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 8 || cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("pf_sv39_stream: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static void stream_body(void)
{
  stream_sum = pf_stream(TEST_VA, LOADS, STRIDE);
  asm volatile("ecall" ::: "memory");
}

// Runs entry in U-mode, which comes back through an ECALL as from S-mode
static inline void enter_user(void (*entry)(void))
{
  register uint64_t pc asm("a0") = (uint64_t)entry;
  register uint64_t resume asm("a1") = (uint64_t)return_pc;
  asm volatile (
    "  li t1, %[mpp_mask]\n"
    "  csrc mstatus, t1\n"
    "  csrw mepc, %[pc]\n"
    "  la t0, 1f\n"
    "  sd t0, 0(%[resume])\n"
    "  sd sp, 8(%[resume])\n"
    "  mret\n"
    "1:\n"
    "  la t0, return_pc\n"
    "  ld sp, 8(t0)\n"
    : [pc] "+r"(pc), [resume] "+r"(resume)
    : [mpp_mask] "i"(MSTATUS_MPP)
    : "ra", "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a2", "a3", "a4", "a5",
      "a6", "a7", "s0", "s1", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
      "memory");
}

static void map(uint64_t *root, uint64_t *level1, uint64_t *level0, uint64_t user, int first)
{
  uint64_t data = (uint64_t)pf_data;

  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G | user);
  root[3] = pte((uint64_t)level1, PTE_V);
  level1[0] = pte((uint64_t)level0, PTE_V);
  for (int page = 0; page < PAGES; page++) {
    level0[page] = pte(data + (first + frame_of_page[page]) * PAGE, PTE_LEAF | user);
  }
}

static uint64_t expected_sum(int first)
{
  uint64_t sum = 0;
  for (int page = 0; page < PAGES; page++) {
    sum += pf_data_sum((first + frame_of_page[page]) * 512, PAGE / STRIDE, STRIDE / 8);
  }
  return sum;
}

static void run(uint64_t *root, int user, int first, int code)
{
  struct prefetch_expect expect;

  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile("sfence.vma" ::: "memory");

  // The request rule works on virtual bits 11:0, so the counts are those of
  // one stream over the virtual pages
  prefetch_expect_stream(&expect, TEST_VA, STRIDE, LOADS, 4);
  expect.used_equals_issued = 0;
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_DEFAULT);
  if (user) {
    enter_user(stream_body);
  } else {
    enter_supervisor(stream_body);
  }
  prefetch_check(&expect, code);
  check(stream_sum == expected_sum(first), code + 1);
}

int main(void)
{
  map(root_supervisor, level1_supervisor, level0_supervisor, 0, 0);
  map(root_user, level1_user, level0_user, PTE_U, PAGES);
  run(root_supervisor, 0, 0, 10);
  run(root_user, 1, PAGES, 20);
  csr_write(satp, 0);
  printf_lite("pf_sv39_stream: sum %lx\n", stream_sum);
  return 0;
}
