# Start-up code shared by every test program
#include "lib.h"

  .section .text.init, "ax"
  .globl _start
_start:
  # clear every register, since the core may start from random state
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  # These fields have no defined reset value, so clear them before use
  li t0, MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR
  csrc mstatus, t0

  # FP unit on, then clear its state
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  fmv.d.x f0, x0
  fmv.d.x f1, x0
  fmv.d.x f2, x0
  fmv.d.x f3, x0
  fmv.d.x f4, x0
  fmv.d.x f5, x0
  fmv.d.x f6, x0
  fmv.d.x f7, x0
  fmv.d.x f8, x0
  fmv.d.x f9, x0
  fmv.d.x f10, x0
  fmv.d.x f11, x0
  fmv.d.x f12, x0
  fmv.d.x f13, x0
  fmv.d.x f14, x0
  fmv.d.x f15, x0
  fmv.d.x f16, x0
  fmv.d.x f17, x0
  fmv.d.x f18, x0
  fmv.d.x f19, x0
  fmv.d.x f20, x0
  fmv.d.x f21, x0
  fmv.d.x f22, x0
  fmv.d.x f23, x0
  fmv.d.x f24, x0
  fmv.d.x f25, x0
  fmv.d.x f26, x0
  fmv.d.x f27, x0
  fmv.d.x f28, x0
  fmv.d.x f29, x0
  fmv.d.x f30, x0
  fmv.d.x f31, x0
  fscsr x0

  # stacks and vectors
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  la t0, trap_stack_top
  csrw mscratch, t0
  la t0, trap_entry
  csrw mtvec, t0

#ifdef LOD_PREFETCH
  # prefetcher setting of a run built with PREFETCH
  li t0, LOD_PREFETCH
  csrw 0x7CD, t0
#endif

  # clear bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd x0, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main
  call exit
3:
  j 3b

# Machine trap entry: the frame holds x0 to x31, and handle_trap returns
# the PC to resume at. The frame sits on its own stack, so a trap taken
# from U or S mode never writes through a virtual stack pointer.
  .align 4
  .globl trap_entry
trap_entry:
  csrrw sp, mscratch, sp
  addi sp, sp, -TRAP_FRAME_BYTES
  SAVE_FRAME
  csrr t0, mscratch
  sd t0, 2*8(sp)
  csrr a0, mcause
  csrr a1, mepc
  csrr a2, mtval
  mv a3, sp
  call handle_trap
  csrw mepc, a0
  addi t0, sp, TRAP_FRAME_BYTES
  csrw mscratch, t0
  RESTORE_FRAME
  ld sp, 2*8(sp)
  mret

# Supervisor trap entry, the same scheme on sscratch
  .align 4
  .globl strap_entry
strap_entry:
  csrrw sp, sscratch, sp
  addi sp, sp, -TRAP_FRAME_BYTES
  SAVE_FRAME
  csrr t0, sscratch
  sd t0, 2*8(sp)
  csrr a0, scause
  csrr a1, sepc
  csrr a2, stval
  mv a3, sp
  call handle_strap
  csrw sepc, a0
  addi t0, sp, TRAP_FRAME_BYTES
  csrw sscratch, t0
  RESTORE_FRAME
  ld sp, 2*8(sp)
  sret

  .bss
  .align 4
trap_stack:
  .space 4096
trap_stack_top:

# Host interface words for the reference simulator
  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
