// Copies in the shapes gcc emits: word loops, unrolled pairs and argument shuffles
#include "lib.h"

#define BYTES 512

static uint8_t source[BYTES + 16] __attribute__((aligned(16)));
static uint8_t target[BYTES + 16] __attribute__((aligned(16)));

__attribute__((noinline)) void *memcpy(void *dest, const void *src, size_t n)
{
  uint8_t *d = dest;
  const uint8_t *s = src;
  if ((((uintptr_t)d | (uintptr_t)s) & 7) == 0) {
    while (n >= 16) {
      uint64_t first = *(const uint64_t *)s;
      uint64_t second = *(const uint64_t *)(s + 8);
      *(uint64_t *)d = first;
      *(uint64_t *)(d + 8) = second;
      d += 16;
      s += 16;
      n -= 16;
    }
  }
  while (n--) {
    *d++ = *s++;
    asm volatile ("");
  }
  return dest;
}

// The store's data register is reloaded by the next instruction
extern void copy_pairs(uint64_t *dest, const uint64_t *src, long count);
// a0 takes a1, then a1 is reloaded from the stack
extern uint64_t shuffle_arguments(uint64_t a, uint64_t b);

asm(
  "  .text\n"
  "  .globl copy_pairs\n"
  "copy_pairs:\n"
  "  ld t0, 0(a1)\n"
  "1:\n"
  "  sd t0, 0(a0)\n"
  "  ld t0, 8(a1)\n"
  "  addi a1, a1, 8\n"
  "  addi a0, a0, 8\n"
  "  addi a2, a2, -1\n"
  "  bnez a2, 1b\n"
  "  ret\n"
  "  .globl shuffle_arguments\n"
  "shuffle_arguments:\n"
  "  addi sp, sp, -16\n"
  "  sd a0, 0(sp)\n"
  "  mv a0, a1\n"
  "  ld a1, 0(sp)\n"
  "  sub a0, a0, a1\n"
  "  mv a2, a0\n"
  "  ld a0, 0(sp)\n"
  "  add a0, a0, a2\n"
  "  addi sp, sp, 16\n"
  "  ret\n");

int main(void)
{
  for (int i = 0; i < BYTES + 16; i++) {
    source[i] = (uint8_t)(i * 13 + 1);
  }
  for (int offset = 0; offset < 9; offset += 4) {
    memset(target, 0, sizeof(target));
    memcpy(target + offset, source + offset, BYTES - offset);
    check(memcmp(target + offset, source + offset, BYTES - offset) == 0, 2 + offset);
  }
  memset(target, 0, sizeof(target));
  copy_pairs((uint64_t *)target, (const uint64_t *)source, BYTES / 8);
  check(memcmp(target, source, BYTES) == 0, 20);
  check(shuffle_arguments(100, 250) == 250, 21);
  check(shuffle_arguments(7, 3) == 3, 22);
  printf_lite("memcpy done\n");
  return 0;
}
