// Design-review row 22 in native mode: a native load joins a prefetch's MSHR
// whose refill returns SLVERR. The region rolls back and the access fault is
// taken precisely in guest mode. The bench answers line 7 of the stream page
// with SLVERR.
#include "lib.h"
#include "native.h"
#define PF_MODEL_OWN_TRAP
#include "pf_model.h"

#define STREAM 0x81870000ul
#define TARGET (STREAM + 7 * LINE_BYTES)
#define ROUNDS 8

uint64_t xlate_join(uint64_t a, uint64_t *buffer, uint64_t *target);

static uint64_t buffer[8];
static volatile uint64_t wrong;

asm(
"  .text\n"
"  .globl xlate_join\n"
"xlate_join:\n"
"  addi a0, a0, 3\n"
"  sd a0, 0(a1)\n"
"  ld t2, 0(a2)\n"
"  add a0, a0, t2\n"
"  sd a0, 8(a1)\n"
"  ret\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 5 && tval == TARGET) {
    load_faults++;
    regs[7] = 0x11;
    return epc + 4;
  }
  wrong++;
  printf_lite("unexpected trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  uint64_t value = 0x20;
  warm(STREAM, LINE_BYTES, 4);
  native_setup();
  for (int round = 0; round < ROUNDS; round++) {
    prefetch_restart(4, 4);
    train(STREAM, LINE_BYTES, 4);
    wait_cycles(40);
    value = xlate_join(value, buffer, (uint64_t *)TARGET);
  }
  prefetch_off();
  native_off();
  printf_lite("pf_model_join_native %lx faults %ld\n", value, load_faults);
  return load_faults == ROUNDS && wrong == 0 && value == 0x20 + ROUNDS * (3 + 0x11) ? 0 : 1;
}
