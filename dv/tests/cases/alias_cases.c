// Alias-table corner cases in native mode. Each guest routine stores and
// then loads, and its hand-written translation hoists the load as a
// protected load above the checking store: in one bundle (store in LS0,
// load in LS1), across bundles, in a region younger than a commit point in
// flight, and with the faulting store as the last one before a commit (in
// LS0 or LS1, commit on the same bundle or the next). The faulting regions
// also write a canary word that the guest code never writes, so a leaked
// store of a rolled-back region changes what the program reads back.
#include "lib.h"
#include "native.h"

#define GUEST_STORE_LOAD(name)        \
  "  .globl " #name "\n"             \
  #name ":\n"                         \
  "  sd a1, 0(a0)\n"                  \
  "  ld a3, 0(a2)\n"                  \
  "  .globl " #name "_ret\n"         \
  #name "_ret:\n"                     \
  "  ret\n"

// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .balign 64\n"
  GUEST_STORE_LOAD(alias_same)
  GUEST_STORE_LOAD(alias_cross)
  GUEST_STORE_LOAD(alias_last_ls0_same)
  GUEST_STORE_LOAD(alias_last_ls1_same)
  GUEST_STORE_LOAD(alias_last_ls0_next)
  GUEST_STORE_LOAD(alias_last_ls1_next)
  "  .globl alias_young\n"
  "alias_young:\n"
  "  addi a4, a4, 1\n"
  "  .globl alias_young_store\n"
  "alias_young_store:\n"
  "  sd a1, 0(a0)\n"
  "  ld a3, 0(a2)\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static uint64_t words[8];
static uint64_t canary[2] = {0x5a5a, 0xa5a5};

#define CASE(name, store, value, load, count)                                   \
  ({                                                                           \
    register uint64_t a0_ asm("a0") = (uint64_t)(store);                       \
    register uint64_t a1_ asm("a1") = (value);                                 \
    register uint64_t a2_ asm("a2") = (uint64_t)(load);                        \
    register uint64_t a3_ asm("a3");                                           \
    register uint64_t a4_ asm("a4") = (count);                                 \
    register uint64_t a5_ asm("a5") = (uint64_t)&canary[0];                    \
    register uint64_t a6_ asm("a6") = 0xbad0bad0ul;                            \
    asm volatile ("call " #name                                                \
                  : "+r"(a0_), "+r"(a1_), "+r"(a2_), "=r"(a3_), "+r"(a4_)     \
                  : "r"(a5_), "r"(a6_)                                         \
                  : "ra", "memory");                                           \
    a3_ + a4_;                                                                 \
  })

// Calls spaced by a pause: a lookup that misses while the refill engine is
// busy starts no refill, and the routines' entries are refilled again after
// rollbacks
#define CASE_PAUSED(name, store, value, load, count)                            \
  ({                                                                           \
    uint64_t result_ = CASE(name, store, value, load, count);                  \
    for (volatile int wait_ = 0; wait_ < 100; wait_++) {                       \
    }                                                                          \
    result_;                                                                   \
  })

#define WARM(name)                                                             \
  do {                                                                         \
    sum += CASE(name, &words[6], 0, &words[6], 0);                              \
    for (volatile int wait_ = 0; wait_ < 100; wait_++) {                       \
    }                                                                          \
  } while (0)

int main(void)
{
  uint64_t sum = 0;
  native_setup();

  // The first call of each routine misses in the lookup and runs in guest
  // mode. The lookup cache refills one bucket at a time and a miss while a
  // refill is busy starts none, so each routine is called once on its own
  // first, with time for its refill.
  WARM(alias_same);
  WARM(alias_cross);
  WARM(alias_young);
  WARM(alias_last_ls0_same);
  WARM(alias_last_ls1_same);
  WARM(alias_last_ls0_next);
  WARM(alias_last_ls1_next);
  for (uint64_t i = 0; i < 6; i++) {
    uint64_t *other = &words[4 + (i & 1)];
    words[i & 3] = 0x1000 + i;
    sum += CASE_PAUSED(alias_same, &words[0], 0x20 + i, &words[0], 0);
    sum += CASE_PAUSED(alias_same, &words[1], 0x30 + i, other, 0);
    sum += CASE_PAUSED(alias_cross, &words[2], 0x40 + i, &words[2], 0);
    sum += CASE_PAUSED(alias_cross, &words[3], 0x50 + i, other, 0);
    sum += CASE_PAUSED(alias_young, &words[0], 0x60 + i, &words[0], i);
    sum += CASE_PAUSED(alias_last_ls0_same, &words[1], 0x70 + i, &words[1], 0);
    sum += CASE_PAUSED(alias_last_ls1_same, &words[2], 0x80 + i, &words[2], 0);
    sum += CASE_PAUSED(alias_last_ls0_next, &words[3], 0x90 + i, &words[3], 0);
    sum += CASE_PAUSED(alias_last_ls1_next, &words[0], 0xa0 + i, &words[0], 0);
  }

  native_off();
  uint64_t seen = canary[0] ^ (canary[1] << 16);
  printf_lite("alias_cases: sum %lx canary %lx words %lx %lx\n", sum, seen, words[0], words[3]);
  check(canary[0] == 0x5a5a && canary[1] == 0xa5a5, 2);
  return 0;
}
