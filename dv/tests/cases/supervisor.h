// Sv39 page-table entries and entry to S-mode for the translation tests
#ifndef SUPERVISOR_H
#define SUPERVISOR_H

#include "lib.h"

#define PTE_V 0x001
#define PTE_R 0x002
#define PTE_W 0x004
#define PTE_X 0x008
#define PTE_U 0x010
#define PTE_G 0x020
#define PTE_A 0x040
#define PTE_D 0x080
#define PTE_LEAF (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

#define PAGE 4096

// Resume PC and stack of the M-mode caller while S-mode code runs; the trap
// handler of the test returns to return_pc[0] on the ECALL from S-mode
uint64_t return_pc[2];

static inline uint64_t pte(uint64_t physical, uint64_t flags)
{
  return ((physical >> 12) << 10) | flags;
}

// Runs entry in S-mode; it comes back through an ECALL that the test's trap
// handler answers with return_pc[0]
static inline void enter_supervisor(void (*entry)(void))
{
  register uint64_t pc asm("a0") = (uint64_t)entry;
  register uint64_t resume asm("a1") = (uint64_t)return_pc;
  asm volatile (
    "  csrr t0, mstatus\n"
    "  li t1, %[mpp_mask]\n"
    "  not t1, t1\n"
    "  and t0, t0, t1\n"
    "  li t1, %[mpp_s]\n"
    "  or t0, t0, t1\n"
    "  csrw mstatus, t0\n"
    "  csrw mepc, %[pc]\n"
    "  la t0, 1f\n"
    "  sd t0, 0(%[resume])\n"
    "  sd sp, 8(%[resume])\n"
    "  mret\n"
    "1:\n"
    "  la t0, return_pc\n"
    "  ld sp, 8(t0)\n"
    : [pc] "+r"(pc), [resume] "+r"(resume)
    : [mpp_mask] "i"(MSTATUS_MPP), [mpp_s] "i"(1 << 11)
    : "ra", "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a2", "a3", "a4", "a5",
      "a6", "a7", "s0", "s1", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
      "memory");
}

#endif
