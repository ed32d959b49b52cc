// Code modification while the translation runs, in native mode under an
// Sv39 identity map in S-mode. A translated routine stores into the page its
// own code comes from, patching another translated routine of that page.
// The store must roll the region back and enter the firmware at the guest
// store on replay, before the store is performed. The firmware empties the
// patched routine's bucket, cleans it and invalidates the lookup cache, so
// after FENCE.I the patched code runs in guest mode and the stale
// translation never runs again. The reference simulator runs the same
// program and checks every result.
#include "lib.h"
#include "native.h"
#include "native_firmware.h"
#include "supervisor.h"

#define UINT_LOG_BUCKET (*(volatile uint64_t *)0x80500018ul)

// Both routines alone in one code page
asm(
  "  .section .text.patched, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_patch_value\n"
  "xlate_patch_value:\n"
  "  addi a0, zero, 111\n"
  "  ret\n"
  "  .globl xlate_patch_store\n"
  "xlate_patch_store:\n"
  "  sw a1, 0(a0)\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

uint64_t xlate_patch_value(void);
void xlate_patch_store(void *address, uint32_t word);

static uint64_t root[512] __attribute__((aligned(4096)));
static uint32_t scratch[4];
static uint64_t results[8];

static void supervisor_main(void)
{
  // Both translations warm. The first call of each misses in the lookup
  // cache, which refills one bucket at a time, so each call is followed by
  // a pause without calls.
  for (int i = 0; i < 3; i++) {
    results[0] += xlate_patch_value();
    for (volatile int wait = 0; wait < 100; wait++) {
    }
    xlate_patch_store(&scratch[i & 1], 0x1234 + i);
    for (volatile int wait = 0; wait < 100; wait++) {
    }
  }

  // The patch: addi a0, zero, 222
  xlate_patch_store((void *)xlate_patch_value, 0x0de00513);
  asm volatile ("fence.i" ::: "memory");
  for (int i = 0; i < 3; i++) {
    results[1 + i] = xlate_patch_value();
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
  printf_lite("codemod_native: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(50);
}

int main(void)
{
  root[1] = pte(0x40000000ul, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
  root[2] = pte(0x80000000ul, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D);
  asm volatile ("fence" ::: "memory");
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  UINT_LOG_BUCKET = native_bucket((uint64_t)xlate_patch_value);
  native_setup_firmware();
  native_setup();
  enter_supervisor(supervisor_main);
  native_off();
  printf_lite("codemod_native: %lu %lu %lu %lu\n", results[0], results[1], results[2], results[3]);
  check(results[0] == 333 && results[1] == 222 && results[2] == 222 && results[3] == 222, 2);
  check(scratch[0] == 0x1236 && scratch[1] == 0x1235, 3);
  return 0;
}
