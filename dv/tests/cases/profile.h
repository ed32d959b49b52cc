// Micro-interrupt log of the firmware routine firmware_log, and the guest
// loops that the profiling tests count
#ifndef PROFILE_H
#define PROFILE_H

#include "lib.h"
#include "lod_csr.h"

#ifndef LOD_CSR_DBTSWUINT
#define LOD_CSR_DBTSWUINT       0x7CC
#endif
#ifndef LOD_UINT_SOFTWARE
#define LOD_UINT_SOFTWARE       4
#endif

#define FIRMWARE_LOG_ENTRY      0x803f0000ul
#define FIRMWARE_EXCEPTION      0x803f0400ul
#define UINT_LOG                ((volatile uint64_t *)0x80500000ul)
#define UINT_LOG_COUNT          UINT_LOG[0]
#define UINT_LOG_THRESHOLD      UINT_LOG[1]
#define UINT_LOG_EXCEPTION      UINT_LOG[2]
#define UINT_LOG_BUCKET         UINT_LOG[3]
#define UINT_LOG_RECORD(i)      (&UINT_LOG[8 + 8 * (i)])

// hot_loop(n) counts n - 1 taken back edges to hot_loop_head with profiling
// on, and turns profiling off before it returns, so its call and return are
// not counted. spaced_jumps() makes four taken jumps to spaced_target1 to 4,
// each followed by 16 instructions.
asm(
  "  .text\n"
  "  .balign 128\n"
  "  .globl hot_loop\n"
  "hot_loop:\n"
  "  li t0, 8\n"
  "  csrs 0x7c0, t0\n"
  "  nop\n"
  "  .globl hot_loop_head\n"
  "hot_loop_head:\n"
  "  addi a0, a0, -1\n"
  "  bnez a0, hot_loop_head\n"
  "  nop\n"
  "  nop\n"
  "  nop\n"
  "  nop\n"
  "  csrc 0x7c0, t0\n"
  "  ret\n"
  "  .balign 128\n"
  "  .globl spaced_jumps\n"
  "spaced_jumps:\n"
  "  li t0, 8\n"
  "  csrs 0x7c0, t0\n"
  "  j spaced_target1\n"
  "  nop\n"
  "  .globl spaced_target1\n"
  "spaced_target1:\n"
  "  .rept 16\n"
  "  addi t1, t1, 1\n"
  "  .endr\n"
  "  j spaced_target2\n"
  "  nop\n"
  "  .globl spaced_target2\n"
  "spaced_target2:\n"
  "  .rept 16\n"
  "  addi t1, t1, 1\n"
  "  .endr\n"
  "  j spaced_target3\n"
  "  nop\n"
  "  .globl spaced_target3\n"
  "spaced_target3:\n"
  "  .rept 16\n"
  "  addi t1, t1, 1\n"
  "  .endr\n"
  "  j spaced_target4\n"
  "  nop\n"
  "  .globl spaced_target4\n"
  "spaced_target4:\n"
  "  .rept 16\n"
  "  addi t1, t1, 1\n"
  "  .endr\n"
  "  csrc 0x7c0, t0\n"
  "  ret\n");

void hot_loop(uint64_t count);
void spaced_jumps(void);
extern char hot_loop_head[];
extern char spaced_target1[], spaced_target2[], spaced_target3[], spaced_target4[];

static inline void firmware_setup(uint64_t control)
{
  UINT_LOG_COUNT = 0;
  UINT_LOG_THRESHOLD = 0;
  UINT_LOG_EXCEPTION = 0;
  UINT_LOG_BUCKET = 0;
  // Native fetch must lie inside the translation cache range
  lod_csr_write(LOD_CSR_DBTTCBASE, 0x80300000ul);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0xfffff00000ul);
  lod_csr_write(LOD_CSR_DBTUINTVEC, FIRMWARE_LOG_ENTRY);
  lod_csr_write(LOD_CSR_DBTFWVEC, FIRMWARE_EXCEPTION);
  lod_csr_write(LOD_CSR_DBTCTRL, control);
}

// Waits a bounded time for record `index` to appear
static inline int log_wait(uint64_t index)
{
  for (int i = 0; i < 400; i++) {
    if (UINT_LOG_COUNT > index) {
      return 1;
    }
  }
  return 0;
}

#endif
