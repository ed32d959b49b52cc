// Prediction-flip micro-interrupts. A translated loop's back edge, a native
// compare-and-branch, runs phases of one-iteration calls (never taken) and
// long calls (taken), so its predicted direction changes at each phase
// switch. With dbtflip 1 every change is reported; with a larger value the
// reports of the branch are at least that many resolutions apart; with 0
// none is. Every report gives a native address inside the loop's
// translation, never one of the firmware's own branches.
#include "profile.h"
#include "native.h"

#define ROUNDS 3

// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_flip_loop\n"
  "xlate_flip_loop:\n"
  "  addi a0, a0, -1\n"
  "  addi a1, a1, 1\n"
  "  bnez a0, xlate_flip_loop\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static uint64_t resolutions;

static void flip_loop(uint64_t count)
{
  register uint64_t a0 asm("a0") = count;
  register uint64_t a1 asm("a1") = 0;
  asm volatile ("call xlate_flip_loop" : "+r"(a0), "+r"(a1) :: "ra", "memory");
  resolutions += a1;
}

// Phases of short and long calls; returns the records added
static uint64_t phases(void)
{
  uint64_t before = UINT_LOG_COUNT;
  for (int round = 0; round < ROUNDS; round++) {
    for (int i = 0; i < 24; i++) {
      flip_loop(1);
    }
    flip_loop(80);
  }
  (void)log_wait(UINT_LOG_COUNT);
  return UINT_LOG_COUNT - before;
}

static void check_addresses(uint64_t from, int code)
{
  for (uint64_t i = from; i < UINT_LOG_COUNT; i++) {
    volatile uint64_t *record = UINT_LOG_RECORD(i);
    if (record[0] != LOD_UINT_FLIP || record[1] < NATIVE_TC_BASE || record[1] >= FIRMWARE_LOG_ENTRY) {
      printf_lite("profile_flip: record %lu cause %lu address %lx\n", i, record[0], record[1]);
      exit(code);
    }
  }
}

int main(void)
{
  native_setup();
  firmware_setup(NATIVE_DBTCTRL | LOD_DBTCTRL_PROFILE);

  // Warm the lookup entry
  for (int i = 0; i < 4; i++) {
    flip_loop(2);
  }

  lod_csr_write(LOD_CSR_DBTFLIP, 0);
  check(phases() == 0, 2);

  lod_csr_write(LOD_CSR_DBTFLIP, 1);
  uint64_t first = UINT_LOG_COUNT;
  uint64_t start = resolutions;
  uint64_t every = phases();
  check_addresses(first, 3);
  printf_lite("profile_flip: dbtflip 1: %lu reports over %lu iterations\n", every,
              resolutions - start);
  check(every >= 2 * ROUNDS - 1, 4);

  lod_csr_write(LOD_CSR_DBTFLIP, 40);
  first = UINT_LOG_COUNT;
  start = resolutions;
  uint64_t spaced = phases();
  check_addresses(first, 5);
  printf_lite("profile_flip: dbtflip 40: %lu reports over %lu iterations\n", spaced,
              resolutions - start);
  check(spaced >= 1 && spaced <= (resolutions - start) / 40 + 1, 6);

  lod_csr_write(LOD_CSR_DBTFLIP, 0xffff);
  check(phases() == 0, 7);

  check(UINT_LOG_EXCEPTION == 0, 8);
  native_off();
  return 0;
}
