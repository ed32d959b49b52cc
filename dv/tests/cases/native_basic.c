// Translated gcc code: loops, calls, loads and stores, multiply and divide, FP
#include "lib.h"
#include "native.h"

#define WORDS 64

static uint64_t data[WORDS];
static uint64_t copy[WORDS];
static double samples[16];

__attribute__((noinline)) uint64_t mix(uint64_t seed, int rounds)
{
  uint64_t value = seed;
  for (int i = 0; i < rounds; i++) {
    value = value * 6364136223846793005ull + 1442695040888963407ull;
    value ^= value >> 29;
    value += (value << 7) | (uint64_t)i;
  }
  return value;
}

__attribute__((noinline)) void fill(uint64_t seed)
{
  for (int i = 0; i < WORDS; i++) {
    seed = seed * 2862933555777941757ull + 3037000493ull;
    data[i] = seed;
  }
}

__attribute__((noinline)) uint64_t checksum(const uint64_t *words, int count)
{
  uint64_t sum = 0;
  for (int i = 0; i < count; i++) {
    sum += words[i] ^ (sum >> 3);
    if (words[i] & 1) {
      sum -= words[i] / 7;
    } else {
      sum += words[i] % 13;
    }
  }
  return sum;
}

__attribute__((noinline)) void move(uint64_t *to, const uint64_t *from, int count)
{
  for (int i = 0; i < count; i++) {
    to[i] = from[i] + (uint64_t)i;
    ((uint32_t *)to)[2 * i + 1] ^= (uint32_t)from[i];
    ((uint8_t *)to)[8 * i + 3] = (uint8_t)i;
  }
}

__attribute__((noinline)) double blend(int count)
{
  double total = 0.5;
  for (int i = 0; i < count; i++) {
    samples[i & 15] = samples[i & 15] * 0.75 + (double)i;
    total = total * 1.0009765625 + samples[i & 15];
  }
  return total;
}

int main(void)
{
  uint64_t result = 0;
  native_setup();
  for (int round = 0; round < 6; round++) {
    fill(result + (uint64_t)round);
    move(copy, data, WORDS);
    result += checksum(copy, WORDS);
    result ^= mix(result, 40);
    result += (uint64_t)blend(40);
  }
  native_off();
  printf_lite("native_basic %lx\n", result);
  return 0;
}
