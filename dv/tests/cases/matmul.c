// Integer matrix multiply with multiply, divide and remainder checks
#include "lib.h"

#define N 16

static int64_t a[N][N];
static int64_t b[N][N];
static int64_t c[N][N];
static int32_t d[N][N];

int main(void)
{
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = (i * 3 + j * 5) % 17 - 8;
      b[i][j] = (i == j) ? 1 : (i * j) % 7 - 3;
    }
  }
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      int64_t sum = 0;
      for (int k = 0; k < N; k++) {
        sum += a[i][k] * b[k][j];
      }
      c[i][j] = sum;
    }
  }

  // Dividing by a non-zero diagonal entry and back must round-trip
  int64_t total = 0;
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      int64_t divisor = (i + j) % 5 + 1;
      int64_t q = c[i][j] / divisor;
      int64_t r = c[i][j] % divisor;
      check(q * divisor + r == c[i][j], 2);
      d[i][j] = (int32_t)((uint32_t)c[i][j] * 2654435761u) / ((int32_t)divisor - 3 == 0 ? 1 : (int32_t)divisor - 3);
      total += c[i][j] + d[i][j];
    }
  }

  // High products and division corner cases
  volatile int64_t big = 0x7fffffffffffffffll;
  volatile int64_t minimum = (int64_t)0x8000000000000000ull;
  volatile int64_t zero = 0;
  volatile int64_t minus_one = -1;
  uint64_t high = (uint64_t)(((__int128)big * big) >> 64);
  check(high == 0x3fffffffffffffffull, 3);
  check(minimum / minus_one == minimum, 4);
  check(minimum % minus_one == 0, 5);
  check(big / zero == -1, 6);
  check(big % zero == big, 7);
  unsigned __int128 wide = (unsigned __int128)(uint64_t)minimum * (uint64_t)big;
  total += (int64_t)(wide >> 64);
  printf_lite("matrix total %ld\n", total);
  return 0;
}
