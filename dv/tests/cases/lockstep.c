// Two load streams 4 KB apart, walked in lockstep
#include "lib.h"

#define WORDS 1280

static int64_t stream[2 * WORDS] __attribute__((aligned(4096)));

int main(void)
{
  for (int i = 0; i < 2 * WORDS; i++) {
    stream[i] = i * 0x10001 - 77;
  }
  int64_t sum = 0;
  for (int pass = 0; pass < 2; pass++) {
    const int64_t *a = stream;
    const int64_t *b = stream + 512;
    for (int i = 0; i < WORDS - 512; i += 2) {
      sum += a[i] ^ b[i];
      sum += a[i + 1] - b[i + 1];
    }
  }
  printf_lite("lockstep sum %ld\n", sum);
  return 0;
}
