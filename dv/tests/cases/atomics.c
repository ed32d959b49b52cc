// AMOs of both widths and LR/SC success and failure
#include "lib.h"

static volatile int64_t word64[4] __attribute__((aligned(64)));
static volatile int32_t word32[4] __attribute__((aligned(64)));

#define AMO(op, width, type, address, value) ({ \
  type old_; \
  asm volatile (#op "." #width " %0, %2, (%1)" : "=r"(old_) : "r"(address), "r"(value) : "memory"); \
  old_; })

static int64_t lr_sc_add(volatile int64_t *address, int64_t value)
{
  int64_t old;
  int64_t failed;
  do {
    asm volatile ("lr.d %0, (%1)" : "=r"(old) : "r"(address) : "memory");
    asm volatile ("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(address), "r"(old + value) : "memory");
  } while (failed);
  return old;
}

int main(void)
{
  word64[0] = 10;
  word32[0] = -5;
  int64_t total = 0;
  total += AMO(amoadd, d, int64_t, &word64[0], 5);
  total += AMO(amoswap, d, int64_t, &word64[0], 100);
  total += AMO(amoxor, d, int64_t, &word64[0], 0xff);
  total += AMO(amoand, d, int64_t, &word64[0], 0xf0);
  total += AMO(amoor, d, int64_t, &word64[0], 0x3);
  total += AMO(amomin, d, int64_t, &word64[0], -7);
  total += AMO(amomax, d, int64_t, &word64[0], 9);
  total += AMO(amominu, d, int64_t, &word64[0], 4);
  total += AMO(amomaxu, d, int64_t, &word64[0], -1);
  total += AMO(amoadd, w, int32_t, &word32[0], 7);
  total += AMO(amoswap, w, int32_t, &word32[0], -100);
  total += AMO(amomin, w, int32_t, &word32[0], 3);
  total += AMO(amomaxu, w, int32_t, &word32[0], 5);
  total += AMO(amoor, w.aqrl, int32_t, &word32[0], 0x40);
  check(word64[0] == -1, 2);

  // Successful LR/SC loop
  word64[1] = 1;
  for (int i = 0; i < 20; i++) {
    total += lr_sc_add(&word64[1], i);
  }
  check(word64[1] == 191, 4);

  // SC without a reservation fails, and an intervening store kills it
  int64_t failed;
  asm volatile ("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(&word64[2]), "r"(5L) : "memory");
  total += failed;
  int64_t old;
  asm volatile ("lr.d %0, (%1)" : "=r"(old) : "r"(&word64[3]) : "memory");
  asm volatile ("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(&word64[3]), "r"(6L) : "memory");
  asm volatile ("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(&word64[3]), "r"(7L) : "memory");
  total += failed + word64[3];
  int32_t old32;
  asm volatile ("lr.w %0, (%1)" : "=r"(old32) : "r"(&word32[1]) : "memory");
  asm volatile ("sc.w %0, %2, (%1)" : "=r"(failed) : "r"(&word32[1]), "r"(-9) : "memory");
  total += failed + word32[1];
  printf_lite("atomics total %ld\n", total);
  return 0;
}
