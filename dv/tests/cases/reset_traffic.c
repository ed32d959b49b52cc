// Copy traffic with many misses and writebacks, safe to restart from reset
#include "lib.h"

#define WORDS (2 * 1024)

static uint64_t area[2][WORDS] __attribute__((aligned(64)));

int main(void)
{
  uint64_t sum = 0;
  for (int i = 0; i < WORDS; i++) {
    area[0][i] = (uint64_t)i * 0x9e3779b97f4a7c15ull;
  }
  for (int round = 0; round < 3; round++) {
    int from = round & 1;
    for (int i = 0; i < WORDS; i += 8) {
      area[!from][i] = area[from][WORDS - 8 - i] + 1;
    }
  }
  for (int i = 0; i < WORDS; i += 8) {
    sum += area[1][i];
  }
  uint64_t expected = 0;
  for (int i = 0; i < WORDS; i += 8) {
    expected += (uint64_t)(WORDS - 8 - i) * 0x9e3779b97f4a7c15ull + 3;
  }
  check(sum == expected, 2);
  printf_lite("reset_traffic: sum %lx\n", sum);
  return 0;
}
