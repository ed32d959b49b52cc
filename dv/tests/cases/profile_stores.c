// Stores around micro-interrupt entries: with a hot-target threshold of 2 a
// loop's back edge raises a request every second iteration, so firmware is
// entered right after stores retire. Every device store and every memory
// store of the loop must still be performed exactly once.
#include "profile.h"

#define WORDS 32

static uint64_t memory_words[WORDS];

// Stores value i + 1 to device scratch word i and to memory word i, with
// profiling on only inside the loop
static void store_loop(volatile uint64_t *device, uint64_t *memory)
{
  uint64_t i = 0;
  asm volatile (
    "  li t0, 8\n"
    "  csrs 0x7c0, t0\n"
    "1:\n"
    "  addi %[i], %[i], 1\n"
    "  sd %[i], 0(%[d])\n"
    "  sd %[i], 0(%[m])\n"
    "  addi %[d], %[d], 8\n"
    "  addi %[m], %[m], 8\n"
    "  bltu %[i], %[n], 1b\n"
    "  nop\n"
    "  nop\n"
    "  csrc 0x7c0, t0\n"
    : [i] "+r"(i), [d] "+r"(device), [m] "+r"(memory)
    : [n] "r"((uint64_t)WORDS)
    : "t0", "memory");
}

int main(void)
{
  firmware_setup(LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE);
  lod_csr_write(LOD_CSR_DBTHOT, 2);
  store_loop((volatile uint64_t *)DEV_SCRATCH, memory_words);
  (void)log_wait(0);
  uint64_t records = UINT_LOG_COUNT;
  int wrong = 0;
  for (int i = 0; i < WORDS; i++) {
    uint64_t device = dev_read(DEV_SCRATCH + 8 * i);
    if (device != (uint64_t)i + 1 || memory_words[i] != (uint64_t)i + 1) {
      wrong++;
      if (wrong <= 4) {
        lod_csr_write(LOD_CSR_DBTHOT, 0);
        printf_lite("profile_stores: word %d device %lx memory %lx\n", i, device, memory_words[i]);
      }
    }
  }
  lod_csr_write(LOD_CSR_DBTHOT, 0);
  printf_lite("profile_stores: %lu micro-interrupts, %d words wrong\n", records, wrong);
  check(records >= 4, 2);
  check(wrong == 0, 3);
  return 0;
}
