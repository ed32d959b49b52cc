// More gated stores in one region than the store buffer holds
#include "lib.h"
#include "native.h"

uint64_t xlate_stores_mid(uint64_t a, uint64_t *b);
uint64_t xlate_stores_last(uint64_t a, uint64_t *b, uint64_t c);

static uint64_t buffer[64];

asm(
"  .text\n"
"  .globl xlate_stores_mid\n"
"xlate_stores_mid:\n"
"  sd a0, 0(a1)\n"
"  sd a0, 8(a1)\n"
"  sd a0, 16(a1)\n"
"  sd a0, 24(a1)\n"
"  sd a0, 32(a1)\n"
"  sd a0, 40(a1)\n"
"  sd a0, 48(a1)\n"
"  sd a0, 56(a1)\n"
"  addi a0, a0, 8\n"
"  sd a0, 64(a1)\n"
"  sd a0, 72(a1)\n"
"  sd a0, 80(a1)\n"
"  sd a0, 88(a1)\n"
"  sd a0, 96(a1)\n"
"  sd a0, 104(a1)\n"
"  sd a0, 112(a1)\n"
"  sd a0, 120(a1)\n"
"  addi a0, a0, 16\n"
"  sd a0, 128(a1)\n"
"  sd a0, 136(a1)\n"
"  sd a0, 144(a1)\n"
"  sd a0, 152(a1)\n"
"  sd a0, 160(a1)\n"
"  sd a0, 168(a1)\n"
"  sd a0, 176(a1)\n"
"  sd a0, 184(a1)\n"
"  addi a0, a0, 24\n"
"  sd a0, 192(a1)\n"
"  sd a0, 200(a1)\n"
"  sd a0, 208(a1)\n"
"  sd a0, 216(a1)\n"
"  sd a0, 224(a1)\n"
"  sd a0, 232(a1)\n"
"  sd a0, 240(a1)\n"
"  sd a0, 248(a1)\n"
"  addi a0, a0, 32\n"
"  sd a0, 256(a1)\n"
"  sd a0, 264(a1)\n"
"  sd a0, 272(a1)\n"
"  sd a0, 280(a1)\n"
"  sd a0, 288(a1)\n"
"  sd a0, 296(a1)\n"
"  sd a0, 304(a1)\n"
"  sd a0, 312(a1)\n"
"  addi a0, a0, 40\n"
"  addi a0, a0, 1\n"
"  ret\n"
"  .globl xlate_stores_last\n"
"xlate_stores_last:\n"
"  sd a2, 0(a1)\n"
"  sd a2, 8(a1)\n"
"  sd a2, 16(a1)\n"
"  sd a2, 24(a1)\n"
"  sd a2, 32(a1)\n"
"  sd a2, 40(a1)\n"
"  sd a2, 48(a1)\n"
"  sd a2, 56(a1)\n"
"  sd a2, 64(a1)\n"
"  sd a2, 72(a1)\n"
"  sd a2, 80(a1)\n"
"  sd a2, 88(a1)\n"
"  sd a2, 96(a1)\n"
"  sd a2, 104(a1)\n"
"  sd a2, 112(a1)\n"
"  sd a2, 120(a1)\n"
"  sd a2, 128(a1)\n"
"  sd a2, 136(a1)\n"
"  sd a2, 144(a1)\n"
"  sd a2, 152(a1)\n"
"  sd a2, 160(a1)\n"
"  sd a2, 168(a1)\n"
"  sd a2, 176(a1)\n"
"  sd a2, 184(a1)\n"
"  sd a2, 192(a1)\n"
"  sd a2, 200(a1)\n"
"  sd a2, 208(a1)\n"
"  sd a2, 216(a1)\n"
"  sd a2, 224(a1)\n"
"  sd a2, 232(a1)\n"
"  sd a2, 240(a1)\n"
"  sd a2, 248(a1)\n"
"  sd a2, 256(a1)\n"
"  fence\n"
"  add a0, a0, a2\n"
"  ret\n");

int main(void)
{
  uint64_t value = 1;
  uint64_t sum = 0;
  native_setup();
  for (int i = 0; i < 6; i++) {
    value = xlate_stores_mid(value, buffer);
    value = xlate_stores_last(value, buffer + 8, value * 3);
    for (int j = 0; j < 48; j++) {
      sum += buffer[j] * (uint64_t)(j + 1);
    }
  }
  native_off();
  printf_lite("native_sb_full %lx\n", sum);
  return 0;
}
