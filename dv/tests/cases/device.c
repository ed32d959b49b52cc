// Device accesses: every read of the counting register is performed exactly once,
// and device stores and loads stay in program order
#include "lib.h"

int main(void)
{
  uint64_t first = dev_read(DEV_COUNTER);
  for (uint64_t i = 1; i <= 40; i++) {
    uint64_t value = dev_read(DEV_COUNTER);
    check(value == first + i, 2);
    dev_write(DEV_SCRATCH + 8 * (i & 7), value * 3);
    check(dev_read(DEV_SCRATCH + 8 * (i & 7)) == value * 3, 3);
  }

  // A read whose result is overwritten at once still happens once
  uint64_t before = dev_read(DEV_COUNTER);
  asm volatile ("ld t0, 0(%0); li t0, 0" :: "r"(DEV_COUNTER) : "t0", "memory");
  check(dev_read(DEV_COUNTER) == before + 2, 4);

  // Two stores to one register and a load of it right behind them
  dev_write(DEV_SCRATCH + 0x48, 3);
  dev_write(DEV_SCRATCH + 0x48, 0);
  check(dev_read(DEV_SCRATCH + 0x48) == 0, 8);
  dev_write(DEV_RANDOM_MASK, 0);
  dev_write(DEV_RANDOM_MASK, 0);
  check(dev_read(DEV_RANDOM_MASK) == 0, 9);

  // Narrow accesses
  volatile uint32_t *word = (volatile uint32_t *)(DEV_SCRATCH + 0x40);
  volatile uint8_t *byte = (volatile uint8_t *)(DEV_SCRATCH + 0x50);
  *word = 0xcafef00du;
  *byte = 0x5a;
  check(*word == 0xcafef00du, 5);
  check(*byte == 0x5a, 6);
  check((dev_read(DEV_SCRATCH + 0x40) >> 32) == 0, 7);
  printf_lite("device: counter at %lu\n", dev_read(DEV_COUNTER));
  return 0;
}
