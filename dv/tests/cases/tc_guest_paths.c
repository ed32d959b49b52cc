// Every path a guest access could take into the translation cache range:
// each raises its precise access fault and leaves the range unchanged
#include "supervisor.h"
#include "lod_csr.h"

#define TC_BASE 0x80700000ul
#define TC_MASK 0xffffffc000ul
#define TC_LAST (TC_BASE | (~TC_MASK & 0xffffffffffull))
#define PATTERN 0x5a5a000000000000ul
#define WINDOW_VA 0xc0000000ul
#define REMAP_VA 0xc0001000ul
#define WALK_VA 0xc0200000ul

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static uint8_t frame[PAGE] __attribute__((aligned(PAGE)));

static volatile uint64_t fault_count;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static volatile uint64_t last_epc;
static volatile int failures;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  if ((cause >> 63) != 0) {
    printf_lite("tc_guest_paths: interrupt %lx\n", cause);
    exit(0x40);
  }
  fault_count++;
  last_cause = cause;
  last_tval = tval;
  last_epc = epc;
  if (cause == 1 || cause == 12) {
    // fetch fault: back to the caller of the jump
    return regs[1];
  }
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

// One access at a labelled instruction; the fault must name that instruction
// and the address, or, for a fetch, the target
#define PROBE(name, insn, address, value, cause, tval) do {                   \
  uint64_t pc_;                                                               \
  uint64_t before_ = fault_count;                                             \
  asm volatile ("la %0, 1f\n1: " insn "\n"                                    \
                : "=&r"(pc_) : "r"(address), "r"(value) : "t0", "ra", "ft0", "memory"); \
  expect(name, before_, pc_, cause, tval);                                    \
} while (0)

static void expect(const char *name, uint64_t before, uint64_t pc, uint64_t cause, uint64_t tval)
{
  int good;
  if (cause == 0) {
    good = fault_count == before;
  } else if (cause == 1) {
    good = fault_count == before + 1 && last_cause == 1 && last_tval == tval;
  } else {
    good = fault_count == before + 1 && last_cause == cause && last_tval == tval && last_epc == pc;
  }
  if (!good) {
    printf_lite("tc_guest_paths: %s: %lu faults, cause %lx tval %lx epc %lx; expected cause %lx tval %lx epc %lx\n",
                name, fault_count - before, last_cause, last_tval, last_epc, cause, tval, pc);
    failures++;
  }
}

// Physical probes, in M-mode without translation or in S-mode through the
// identity window of the root table
static void direct_probes(void)
{
  uint64_t lr_word = (uint64_t)&frame[0x200];

  PROBE("sd", "sd %2, 0(%1)", TC_BASE + 0x100, 0x11ul, 7, TC_BASE + 0x100);
  PROBE("sb", "sb %2, 0(%1)", TC_BASE + 0x207, 0x22ul, 7, TC_BASE + 0x207);
  PROBE("sh", "sh %2, 0(%1)", TC_BASE + 0x30a, 0x33ul, 7, TC_BASE + 0x30a);
  PROBE("sw", "sw %2, 0(%1)", TC_BASE + 0x404, 0x44ul, 7, TC_BASE + 0x404);
  asm volatile ("fmv.d.x ft0, %0" :: "r"(0x55ul) : "ft0");
  PROBE("fsd", "fsd ft0, 0(%1)", TC_BASE + 0x508, 0x55ul, 7, TC_BASE + 0x508);
  PROBE("amoswap.d", "amoswap.d t0, %2, (%1)", TC_BASE + 0x600, 0x66ul, 7, TC_BASE + 0x600);
  PROBE("amoadd.w", "amoadd.w t0, %2, (%1)", TC_BASE + 0x704, 0x77ul, 7, TC_BASE + 0x704);
  PROBE("amoor.d", "amoor.d zero, %2, (%1)", TC_BASE + 0x808, 0x88ul, 7, TC_BASE + 0x808);
  PROBE("lr.d", "lr.d t0, (%1)", TC_BASE + 0x900, 0x99ul, 5, TC_BASE + 0x900);
  asm volatile ("lr.d t0, (%0)" :: "r"(lr_word) : "t0", "memory");
  PROBE("sc.d", "sc.d t0, %2, (%1)", TC_BASE + 0xa00, 0xaaul, 7, TC_BASE + 0xa00);
  PROBE("sc.w", "sc.w t0, %2, (%1)", TC_BASE + 0xa04, 0xabul, 7, TC_BASE + 0xa04);

  // The edges of the range, and a store that would straddle its lower edge
  PROBE("last dword", "sd %2, 0(%1)", TC_LAST - 7, 0xbbul, 7, TC_LAST - 7);
  PROBE("last byte", "sb %2, 0(%1)", TC_LAST, 0xbcul, 7, TC_LAST);
  PROBE("straddle", "sd %2, 0(%1)", TC_BASE - 4, 0xbdul, 6, TC_BASE - 4);
  PROBE("below", "sd %2, 0(%1)", TC_BASE - 8, 0xbeul, 0, 0);
  PROBE("above", "sd %2, 0(%1)", TC_LAST + 1, 0xbful, 0, 0);

  // A store paired behind a good store, and a store right behind a load
  {
    uint64_t pc;
    uint64_t before = fault_count;
    asm volatile ("la %0, 1f\n  sd %2, 0(%1)\n1: sd %2, 8(%1)\n"
                  : "=&r"(pc) : "r"(TC_BASE - 8), "r"(0xc0ul) : "memory");
    expect("pair", before, pc, 7, TC_BASE);
    check(*(volatile uint64_t *)(TC_BASE - 8) == 0xc0, 5);
  }
  PROBE("ld", "ld t0, 0(%1)", TC_BASE + 0xc00, 0xc1ul, 5, TC_BASE + 0xc00);
  PROBE("fld", "fld ft0, 0(%1)", TC_BASE + 0xc08, 0xc2ul, 5, TC_BASE + 0xc08);
  PROBE("fetch", "jalr ra, 0(%1)", TC_BASE + 0xd00, 0xc3ul, 1, TC_BASE + 0xd00);
}

// Translated probes: a leaf into the range, a walk through a table inside the
// range, and a page remapped into the range while a store to it is buffered
static void translated_probes(void)
{
  PROBE("leaf sd", "sd %2, 0(%1)", WINDOW_VA + 0x10, 0xd1ul, 7, WINDOW_VA + 0x10);
  PROBE("leaf amo", "amoadd.d t0, %2, (%1)", WINDOW_VA + 0x18, 0xd2ul, 7, WINDOW_VA + 0x18);
  PROBE("leaf ld", "ld t0, 0(%1)", WINDOW_VA + 0x20, 0xd3ul, 5, WINDOW_VA + 0x20);
  PROBE("leaf fetch", "jalr ra, 0(%1)", WINDOW_VA + 0x100, 0xd4ul, 1, WINDOW_VA + 0x100);
  PROBE("walk sd", "sd %2, 0(%1)", WALK_VA + 0x28, 0xd5ul, 7, WALK_VA + 0x28);
  PROBE("walk ld", "ld t0, 0(%1)", WALK_VA + 0x30, 0xd6ul, 5, WALK_VA + 0x30);
  PROBE("walk fetch", "jalr ra, 0(%1)", WALK_VA + 0x40, 0xd7ul, 1, WALK_VA + 0x40);
}

static void remap_probes(void)
{
  // The page first maps a good frame; a store to it stays buffered
  PROBE("before remap", "sd %2, 0(%1)", REMAP_VA + 0x38, 0xe1ul, 0, 0);
  level0[1] = pte(TC_BASE + PAGE, PTE_LEAF);
  asm volatile ("sfence.vma" ::: "memory");
  PROBE("after remap sd", "sd %2, 0(%1)", REMAP_VA + 0x38, 0xe2ul, 7, REMAP_VA + 0x38);
  PROBE("after remap ld", "ld t0, 0(%1)", REMAP_VA + 0x38, 0xe3ul, 5, REMAP_VA + 0x38);
  // Without a fence: store, remap, store to the same address at once
  level0[1] = pte((uint64_t)frame, PTE_LEAF);
  asm volatile ("sfence.vma" ::: "memory");
  {
    uint64_t loaded;
    uint64_t before = fault_count;
    uint64_t entry = pte(TC_BASE + PAGE, PTE_LEAF);
    asm volatile ("sd %2, 0(%1)\n  sd %3, 8(%4)\n  sfence.vma\n  sd %2, 0(%1)\n  ld %0, 0(%1)\n"
                  : "=&r"(loaded)
                  : "r"(REMAP_VA + 0x40), "r"(0xe4ul), "r"(entry), "r"(level0)
                  : "memory");
    (void)loaded;
    if (fault_count != before + 2 || last_cause != 5 || last_tval != REMAP_VA + 0x40) {
      printf_lite("tc_guest_paths: remap in flight: %lu faults, last cause %lx tval %lx\n",
                  fault_count - before, last_cause, last_tval);
      failures++;
    }
  }
}

static void supervisor_body(void)
{
  translated_probes();
  remap_probes();
  asm volatile ("ecall" ::: "memory");
}

static void supervisor_direct(void)
{
  direct_probes();
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  volatile uint64_t *range = (volatile uint64_t *)TC_BASE;
  int words = (int)((TC_LAST + 1 - TC_BASE) / 8);

  // The range holds a pattern, a page table and code, written before it is set
  for (int i = 0; i < words; i++) {
    range[i] = PATTERN | (uint64_t)i;
  }
  uint64_t *table = (uint64_t *)(TC_BASE + 2 * PAGE);
  table[0] = pte((uint64_t)frame, PTE_LEAF | PTE_X);
  table[1] = pte((uint64_t)frame, PTE_LEAF | PTE_X);
  *(volatile uint32_t *)(TC_BASE + 0xd00) = 0x00008067;
  *(volatile uint32_t *)(TC_BASE + 0x100) = 0x00008067;
  *(uint32_t *)(frame + 0x40) = 0x00008067;
  *(uint32_t *)(frame + 0x100) = 0x00008067;
  asm volatile ("fence.i" ::: "memory");

  // Root: device and memory gigapages, then VA 0xc0000000 through level1:
  // megapage 0 through level0 (page 0 into the range, page 1 a good frame),
  // megapage 1 through a table inside the range
  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  root[3] = pte((uint64_t)level1, PTE_V);
  level1[0] = pte((uint64_t)level0, PTE_V);
  level1[1] = pte((uint64_t)table, PTE_V);
  level0[0] = pte(TC_BASE, PTE_LEAF | PTE_X);
  level0[1] = pte((uint64_t)frame, PTE_LEAF);
  csr_set(mstatus, MSTATUS_FS_INITIAL);

  lod_csr_write(LOD_CSR_DBTTCBASE, TC_BASE);
  lod_csr_write(LOD_CSR_DBTTCMASK, TC_MASK);
  asm volatile ("sfence.vma" ::: "memory");

  // M-mode without translation
  direct_probes();

  // S-mode with translation, first through the identity window, then the rest
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor(supervisor_direct);
  enter_supervisor(supervisor_body);
  csr_write(satp, 0);
  asm volatile ("sfence.vma" ::: "memory");

  // Nothing in the range changed
  lod_csr_write(LOD_CSR_DBTTCMASK, 0);
  asm volatile ("fence" ::: "memory");
  for (int i = 0; i < words; i++) {
    uint64_t expected = PATTERN | (uint64_t)i;
    if (i == 2 * PAGE / 8) {
      expected = table[0];
    } else if (i == 2 * PAGE / 8 + 1) {
      expected = table[1];
    } else if (i == 0xd00 / 8 || i == 0x100 / 8) {
      continue;
    }
    if (range[i] != expected) {
      printf_lite("tc_guest_paths: range word %x is %lx, expected %lx\n", i * 8, range[i], expected);
      failures++;
      break;
    }
  }
  check(*(volatile uint64_t *)(frame + 0x38) == 0xe1, 3);
  printf_lite("tc_guest_paths: %lu faults, %d failures\n", fault_count, failures);
  return failures == 0 ? 0 : 4;
}
