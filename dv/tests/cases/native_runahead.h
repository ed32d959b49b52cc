// Runahead on for native tests that the reference simulator also runs: the
// writes are skipped there, as in native_setup, and the comparison leaves
// the routine out. The miss timer is the argument.
#ifndef NATIVE_RUNAHEAD_H
#define NATIVE_RUNAHEAD_H

void native_setup_runahead(unsigned long timer);

asm(
  "  .section .text.native_setup_runahead, \"ax\"\n"
  "  .globl native_setup_runahead\n"
  "  .type native_setup_runahead, @function\n"
  "native_setup_runahead:\n"
  "  csrr t0, marchid\n"
  "  bnez t0, 1f\n"
  "  csrw 0x7c3, a0\n"
  "  li t0, 4\n"
  "  csrs 0x7c0, t0\n"
  "1:\n"
  "  li t0, 0\n"
  "  ret\n"
  "  .size native_setup_runahead, .-native_setup_runahead\n"
  "  .text\n");

#endif
