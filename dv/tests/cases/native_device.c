// Device loads and stores inside translated regions: mid-region and on the commit bundle
#include "lib.h"
#include "native.h"

uint64_t xlate_device_mid(uint64_t a, uint64_t b);
uint64_t xlate_device_last(uint64_t a, uint64_t b);

asm(
"  .text\n"
"  .globl xlate_device_mid\n"
"xlate_device_mid:\n"
"  li t1, 0x40000100\n"
"  add a0, a0, a1\n"
"  xori a2, a1, 0x55\n"
"  ld t2, 0(t1)\n"
"  add a0, a0, t2\n"
"  slli a3, a0, 3\n"
"  xor a0, a3, a2\n"
"  sd a0, 8(t1)\n"
"  addi a0, a0, 7\n"
"  srli a3, a0, 5\n"
"  add a0, a0, a3\n"
"  ret\n"
"  .globl xlate_device_last\n"
"xlate_device_last:\n"
"  li t1, 0x40000100\n"
"  mul a2, a0, a1\n"
"  add a0, a0, a2\n"
"  srai a3, a0, 7\n"
"  sub a0, a0, a3\n"
"  addi a0, a0, 3\n"
"  ld t2, 16(t1)\n"
"  fence\n"
"  add a0, a0, t2\n"
"  ret\n");

int main(void)
{
  uint64_t value = 0x1234;
  dev_write(DEV_SCRATCH, 0x5a5a);
  dev_write(DEV_SCRATCH + 16, 0x77);
  native_setup();
  for (uint64_t i = 0; i < 10; i++) {
    value = xlate_device_mid(value, i);
    value = xlate_device_last(value, i + 3);
  }
  native_off();
  printf_lite("native_device %lx\n", value);
  return 0;
}
