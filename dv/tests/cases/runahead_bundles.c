// Runahead over load-load and load-store bundles, and a runahead-only store
#include "lib.h"
#include "lod_csr.h"

#define LINES 48
#define RUNS 8
#define FLAGS 24
#define SWEEP_BASE 0x81800000ul
#define SWEEP_LINES 16

// Initialized tables, so their lines come from memory on first use
asm(
  "  .data\n"
  "  .balign 64\n"
  "  .globl tables\n"
  "tables:\n"
  "  .set index, 0\n"
  "  .rept 8 * 48 * 8\n"
  "  .dword index * 0x10001 + 0x5a5a0000\n"
  "  .set index, index + 1\n"
  "  .endr\n"
  "  .balign 64\n"
  "  .globl flags\n"
  "flags:\n"
  "  .rept 23\n"
  "  .dword 0, 0, 0, 0, 0, 0, 0, 0\n"
  "  .endr\n"
  "  .dword 1, 0, 0, 0, 0, 0, 0, 0\n"
  "  .text\n");

extern uint64_t tables[RUNS][LINES][8];
extern uint64_t flags[FLAGS][8];
static uint64_t canary[FLAGS];

// Per line: two loads in one bundle, then a load paired with a store, then a
// load of the stored word
static uint64_t kernel(uint64_t (*table)[8])
{
  uint64_t sum = 0;
  for (int line = 0; line < LINES; line++) {
    uint64_t *word = table[line];
    uint64_t a, b, c, d;
    asm volatile (
      "  ld %[a], 0(%[word])\n"
      "  ld %[b], 8(%[word])\n"
      "  add %[c], %[a], %[b]\n"
      "  xor %[d], %[a], %[sum]\n"
      "  ld %[a], 16(%[word])\n"
      "  sd %[c], 24(%[word])\n"
      "  ld %[b], 32(%[word])\n"
      "  sd %[d], 40(%[word])\n"
      "  ld %[c], 24(%[word])\n"
      "  ld %[d], 40(%[word])\n"
      : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c), [d] "=&r"(d)
      : [word] "r"(word), [sum] "r"(sum)
      : "memory");
    sum = sum * 31 + a + b * 3 + c * 5 + d * 7;
  }
  return sum;
}

// The same sums from the initial values alone
static uint64_t model(int run)
{
  uint64_t sum = 0;
  for (int line = 0; line < LINES; line++) {
    uint64_t base = ((uint64_t)run * LINES + line) * 8;
    uint64_t w0 = base * 0x10001 + 0x5a5a0000;
    uint64_t w1 = (base + 1) * 0x10001 + 0x5a5a0000;
    uint64_t w2 = (base + 2) * 0x10001 + 0x5a5a0000;
    uint64_t w4 = (base + 4) * 0x10001 + 0x5a5a0000;
    uint64_t c = w0 + w1;
    uint64_t d = w0 ^ sum;
    sum = sum * 31 + w2 + w4 * 3 + c * 5 + d * 7;
  }
  return sum;
}

int main(void)
{
  static const uint16_t timers[RUNS] = {0, 1, 4, 16, 60, 100, 150, 190};

  for (int run = 0; run < RUNS; run++) {
    if (timers[run] == 0) {
      lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
    } else {
      lod_csr_write(LOD_CSR_DBTMISSTIMER, timers[run]);
      lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
    }
    uint64_t sum = kernel(tables[run]);
    uint64_t expected = model(run);
    if (sum != expected) {
      printf_lite("runahead_bundles: run %d timer %d sum %lx expected %lx\n",
                  run, (int)timers[run], sum, expected);
      exit(2 + run);
    }
  }

  // Stored words are in memory once the buffer is empty
  asm volatile ("fence" ::: "memory");
  for (int run = 0; run < RUNS; run++) {
    uint64_t sum = 0;
    for (int line = 0; line < LINES; line++) {
      uint64_t base = ((uint64_t)run * LINES + line) * 8;
      uint64_t w0 = base * 0x10001 + 0x5a5a0000;
      uint64_t w1 = (base + 1) * 0x10001 + 0x5a5a0000;
      check(tables[run][line][3] == w0 + w1, 20);
      check(tables[run][line][5] == (w0 ^ sum), 21);
      uint64_t w2 = (base + 2) * 0x10001 + 0x5a5a0000;
      uint64_t w4 = (base + 4) * 0x10001 + 0x5a5a0000;
      sum = sum * 31 + w2 + w4 * 3 + (w0 + w1) * 5 + (w0 ^ sum) * 7;
    }
  }

  // Miss timers around the memory latency, so that runahead is entered in
  // about the cycle the trigger line returns
  uint64_t region = SWEEP_BASE;
  for (uint64_t timer = 120; timer <= 200; timer += 2) {
    lod_csr_write(LOD_CSR_DBTMISSTIMER, timer);
    lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
    uint64_t sum = 0;
    for (uint64_t line = 0; line < SWEEP_LINES; line++) {
      uint64_t a, b;
      asm volatile (
        "  ld %[a], 0(%[word])\n"
        "  ld %[b], 8(%[word])\n"
        "  add %[a], %[a], %[line]\n"
        "  sd %[a], 16(%[word])\n"
        "  ld %[b], 16(%[word])\n"
        : [a] "=&r"(a), [b] "=&r"(b)
        : [word] "r"(region + line * 64), [line] "r"(line + timer)
        : "memory");
      sum += b;
    }
    lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
    if (sum != SWEEP_LINES * timer + SWEEP_LINES * (SWEEP_LINES - 1) / 2) {
      printf_lite("runahead_bundles: timer %lu sum %lu\n", timer, sum);
      exit(40);
    }
    region += SWEEP_LINES * 64 + 4096;
  }

  // The flag of the last line is set, so its store is skipped; runahead sees
  // an invalid flag and follows the prediction into the store
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 4);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  for (int i = 0; i < FLAGS; i++) {
    asm volatile (
      "  ld t0, 0(%[flag])\n"
      "  bnez t0, 1f\n"
      "  sd %[marker], 0(%[slot])\n"
      "1:\n"
      :: [flag] "r"(flags[i]), [marker] "r"(0xc0ffeeul + i), [slot] "r"(&canary[i])
      : "t0", "memory");
  }
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  asm volatile ("fence" ::: "memory");
  for (int i = 0; i < FLAGS - 1; i++) {
    check(canary[i] == 0xc0ffeeul + i, 30);
  }
  check(*(volatile uint64_t *)&canary[FLAGS - 1] == 0, 31);

  printf_lite("runahead_bundles: done\n");
  return 0;
}
