// Runahead exits while bundles that write x1 to x31 and f0 to f31 pass W
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define ROUNDS 96
#define TIMER_FIRST 24
#define TIMER_STEP 3
#define LINE_BASE 0x81000000ul
#define LINE_STRIDE 0x440ul

// Every block adds 1 to each register from x3 to x31 and doubles each of f0
// to f31. x1 and x2 go up by 16 in the even blocks and down in the odd ones,
// so the return still works. An exit that lets one of these writes land on
// the restored registers makes the replay count twice, which the reference
// sees at the exit commit.
asm(
  "  .macro stream_block step\n"
  "  addi x1, x1, \\step\n"
  "  addi x2, x2, \\step\n"
  "  .irp r, 3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31\n"
  "  addi x\\r, x\\r, 1\n"
  "  .endr\n"
  "  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31\n"
  "  fadd.d f\\r, f\\r, f\\r\n"
  "  .endr\n"
  "  .endm\n"
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_restore_stream\n"
  "ra_restore_stream:\n"
  "  li t1, 0\n"
  "  .globl ra_restore_region\n"
  "ra_restore_region:\n"
  "  ld t1, 0(a0)\n"
  "  stream_block 16\n"
  "  stream_block -16\n"
  "  stream_block 16\n"
  "  stream_block -16\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n"

  // a0 missing line. Saves what the stream changes beyond the caller-saved
  // registers, loads the FP registers with small integers and runs the stream.
  "  .globl restore_round\n"
  "restore_round:\n"
  "  la t0, restore_saved\n"
  "  sd ra, 0(t0)\n"
  "  sd sp, 8(t0)\n"
  "  sd gp, 16(t0)\n"
  "  sd tp, 24(t0)\n"
  "  .irp r, 8,9,18,19,20,21,22,23,24,25,26,27\n"
  "  sd x\\r, (\\r * 8)(t0)\n"
  "  fsd f\\r, (256 + \\r * 8)(t0)\n"
  "  .endr\n"
  "  li t1, 1\n"
  "  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31\n"
  "  fcvt.d.l f\\r, t1\n"
  "  addi t1, t1, 1\n"
  "  .endr\n"
  "  call ra_restore_stream\n"
  "  la t0, restore_saved\n"
  "  ld ra, 0(t0)\n"
  "  ld sp, 8(t0)\n"
  "  ld gp, 16(t0)\n"
  "  ld tp, 24(t0)\n"
  "  .irp r, 8,9,18,19,20,21,22,23,24,25,26,27\n"
  "  ld x\\r, (\\r * 8)(t0)\n"
  "  fld f\\r, (256 + \\r * 8)(t0)\n"
  "  .endr\n"
  "  ret\n"

  "  .data\n"
  "  .balign 64\n"
  "restore_saved:\n"
  "  .zero 512\n"
  "  .text\n");

void restore_round(uint64_t line);

int main(void)
{
  native_setup();

  // The first call runs in guest mode and installs the lookup entry
  restore_round(LINE_BASE - LINE_STRIDE);
  for (volatile int wait = 0; wait < 200; wait++) {
  }

  // Each round misses on a new line, and the timer moves the exit along the
  // stream
  for (int round = 0; round < ROUNDS; round++) {
    native_setup_runahead(TIMER_FIRST + TIMER_STEP * round);
    restore_round(LINE_BASE + LINE_STRIDE * (uint64_t)round);
  }

  native_off();
  return 0;
}
