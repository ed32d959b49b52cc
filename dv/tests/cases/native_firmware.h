// Micro-interrupt and firmware exception vectors for native tests that the
// reference simulator also runs: the writes are skipped there, as in
// native_setup, and the comparison leaves the routine out
#ifndef NATIVE_FIRMWARE_H
#define NATIVE_FIRMWARE_H

void native_setup_firmware(void);

asm(
  "  .section .text.native_setup_firmware, \"ax\"\n"
  "  .globl native_setup_firmware\n"
  "  .type native_setup_firmware, @function\n"
  "native_setup_firmware:\n"
  "  csrr t0, marchid\n"
  "  bnez t0, 1f\n"
  "  li t0, 0x803f0000\n"
  "  csrw 0x7c9, t0\n"
  "  li t0, 0x803f0400\n"
  "  csrw 0x7ca, t0\n"
  "1:\n"
  "  li t0, 0\n"
  "  ret\n"
  "  .size native_setup_firmware, .-native_setup_firmware\n"
  "  .text\n");

// Bucket of a guest entry point in the hash table of native.h
static inline uint64_t native_bucket(uint64_t va)
{
  uint64_t fold = ((va >> 1) & 0xffff) ^ ((va >> 17) & 0xffff) ^ ((va >> 33) & 0x7f);
  return NATIVE_HASH_BASE + (fold & ((1u << NATIVE_HASH_SIZE) - 1)) * 64;
}

#endif
