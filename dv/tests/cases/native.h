// Translation cache layout of the native tests and the DBT CSR setup
#ifndef NATIVE_H
#define NATIVE_H

// The translator (dv/scripts/translate.py) places routines, hash buckets and
// the bitmap at these addresses
#define NATIVE_TC_BASE      0x80300000
#define NATIVE_TC_MASK      0xfffff00000
#define NATIVE_HASH_BASE    0x80300000
#define NATIVE_HASH_SIZE    10
#define NATIVE_BITMAP_BASE  0x80310000
#define NATIVE_DBTCTRL      0x13

#ifdef __ASSEMBLER__
#define NATIVE_SETUP call native_setup
#else
void native_setup(void);
void native_off(void);
#endif

// The reference simulator has no DBT CSRs, so both routines skip the writes
// when marchid is not zero and leave t0 cleared either way. The comparison
// drops their records from the instruction-by-instruction check.
#ifndef NATIVE_NO_SETUP_CODE
#ifdef __ASSEMBLER__
#define NATIVE_ASM(text) text
#else
#define NATIVE_ASM(text) asm(text);
#endif
NATIVE_ASM(
"  .section .text.native_setup, \"ax\"\n"
"  .globl native_setup\n"
"  .type native_setup, @function\n"
"native_setup:\n"
"  csrr t0, marchid\n"
"  bnez t0, 1f\n"
"  li t0, 0x80300000\n"
"  csrw 0x7c4, t0\n"
"  li t0, 0xfffff00000\n"
"  csrw 0x7c5, t0\n"
"  li t0, 0x80300000\n"
"  csrw 0x7c6, t0\n"
"  li t0, 10\n"
"  csrw 0x7c7, t0\n"
"  li t0, 0x80310000\n"
"  csrw 0x7c8, t0\n"
"  li t0, 0x13\n"
"  csrw 0x7c0, t0\n"
"1:\n"
"  li t0, 0\n"
"  ret\n"
"  .size native_setup, .-native_setup\n"
"  .globl native_off\n"
"  .type native_off, @function\n"
"native_off:\n"
"  csrr t0, marchid\n"
"  bnez t0, 1f\n"
"  li t0, 1\n"
"  csrw 0x7c0, t0\n"
"1:\n"
"  li t0, 0\n"
"  ret\n"
"  .size native_off, .-native_off\n"
"  .text\n")
#endif

#endif
