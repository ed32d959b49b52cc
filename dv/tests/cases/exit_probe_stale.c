// An EXIT x1 into a translated return site after the site's lookup entry has
// changed. The exit is predicted from the BTB and the return stack, and fetch
// looks up the return address beside the callee's native block. The return
// site adds 1 in guest mode, 2 in its first translation and 3 in its second,
// and the other site adds 16 in both modes, so a round's sum shows which code
// ran. Once the firmware has switched the entry and invalidated the TLC, the
// old translation must never run again.
#include "lib.h"
#include "native.h"
#include "lod_csr.h"

#define FIRMWARE_VECTOR 0x80380c00ul
#define SITE_FIRST      0x80380800ul
#define SITE_SECOND     0x80380a00ul
#define ROUNDS          2000
#define STEADY_ROUNDS   64

#define GUEST_SUM       17
#define FIRST_SUM       18
#define SECOND_SUM      19

uint64_t stale_round(void);
asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl stale_callee\n"
  "stale_callee:\n"
  "  addi a4, a4, 1\n"
  "  ret\n"
  "  .balign 64\n"
  "  .globl stale_round\n"
  "stale_round:\n"
  "  mv t3, ra\n"
  "  li a3, 0\n"
  "  .balign 32\n"
  "  .globl stale_site_a\n"
  "stale_site_a:\n"
  "  jal ra, stale_callee\n"
  "  .globl stale_return_a\n"
  "stale_return_a:\n"
  "  addi a3, a3, 1\n"
  "  j stale_site_b\n"
  "  .balign 32\n"
  "  .globl stale_site_b\n"
  "stale_site_b:\n"
  "  jal ra, stale_callee\n"
  "  .globl stale_return_b\n"
  "stale_return_b:\n"
  "  addi a3, a3, 16\n"
  "  j stale_tail\n"
  "  .balign 32\n"
  "  .globl stale_tail\n"
  "stale_tail:\n"
  "  mv a0, a3\n"
  "  jr t3\n");

static volatile uint64_t request[5];

static uint64_t bucket_of(uint64_t va)
{
  uint64_t fold = ((va >> 1) & 0xffff) ^ ((va >> 17) & 0xffff) ^ ((va >> 33) & 0x7f);
  return NATIVE_HASH_BASE + (fold & ((1u << NATIVE_HASH_SIZE) - 1)) * 64;
}

// Runs rounds until one sums to want, then requires want for a steady run.
// Until then only the guest sum is allowed, so the old translation fails.
static void expect_sum(uint64_t want, int code)
{
  int round = 0;
  for (; round < ROUNDS; round++) {
    uint64_t sum = stale_round();
    if (sum == want) {
      break;
    }
    check(sum == GUEST_SUM, code + 1);
  }
  check(round < ROUNDS, code);
  for (int steady = 0; steady < STEADY_ROUNDS; steady++) {
    check(stale_round() == want, code + 2);
  }
}

// The firmware rewrites word 1 of the site's bucket entry, cleans the line
// and invalidates the TLC for the site or for everything
static void switch_entry(uint64_t native, uint64_t everything)
{
  extern char stale_return_a[];
  uint64_t va = (uint64_t)stale_return_a;
  request[0] = bucket_of(va) + 8;
  request[1] = (native >> 4) | ((va >> 12) << 36);
  request[2] = va;
  request[3] = everything;
  request[4] = 0;
  csr_write(0x7cc, (uint64_t)request);
  for (int i = 0; i < 1000 && request[4] == 0; i++) {
  }
  check(request[4] == 1, 30);
}

int main(void)
{
  check(stale_round() == GUEST_SUM, 1);
  native_setup();
  csr_write(LOD_CSR_DBTUINTVEC, FIRMWARE_VECTOR);

  expect_sum(FIRST_SUM, 2);
  switch_entry(SITE_SECOND, 0);
  expect_sum(SECOND_SUM, 6);
  switch_entry(SITE_FIRST, 1);
  expect_sum(FIRST_SUM, 10);

  native_off();
  check(stale_round() == GUEST_SUM, 14);
  return 0;
}
