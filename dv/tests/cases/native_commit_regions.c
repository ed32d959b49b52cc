// Design-review row 2: every guest instruction of the region is a commit point,
// and each writes one slot. A timer interrupt rolls back to the last commit, and
// the handler checks that exactly the stores before the interrupted PC are in
// memory: a commit that also committed the next region's store would show here.
#include "lib.h"
#include "native.h"

#define SLOTS 8

uint64_t slots[SLOTS];
void xlate_regions(uint64_t *slots, uint64_t value);
extern char region_store_0[], region_store_1[], region_store_2[], region_store_3[];
extern char region_store_4[], region_store_5[], region_store_6[], region_store_7[], region_end[];

static char *const stores[SLOTS + 1] = {
  region_store_0, region_store_1, region_store_2, region_store_3,
  region_store_4, region_store_5, region_store_6, region_store_7, region_end
};
static volatile uint64_t interrupts;
static volatile uint64_t inside;
static volatile uint64_t errors;

asm(
"  .text\n"
"  .globl xlate_regions\n"
"xlate_regions:\n"
"  .globl region_store_0\n"
"region_store_0:\n"
"  sd a1, 0(a0)\n"
"  .globl region_store_1\n"
"region_store_1:\n"
"  sd a1, 8(a0)\n"
"  .globl region_store_2\n"
"region_store_2:\n"
"  sd a1, 16(a0)\n"
"  .globl region_store_3\n"
"region_store_3:\n"
"  sd a1, 24(a0)\n"
"  .globl region_store_4\n"
"region_store_4:\n"
"  sd a1, 32(a0)\n"
"  .globl region_store_5\n"
"region_store_5:\n"
"  sd a1, 40(a0)\n"
"  .globl region_store_6\n"
"region_store_6:\n"
"  sd a1, 48(a0)\n"
"  .globl region_store_7\n"
"region_store_7:\n"
"  sd a1, 56(a0)\n"
"  .globl region_end\n"
"region_end:\n"
"  ret\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == ((1ul << 63) | 7)) {
    interrupts++;
    if (epc >= (uint64_t)stores[0] && epc <= (uint64_t)stores[SLOTS]) {
      uint64_t done = (epc - (uint64_t)stores[0]) / 4;
      uint64_t value = slots[0];
      inside++;
      for (uint64_t i = 1; i < SLOTS; i++) {
        uint64_t expected = (done == 0 || i < done) ? value : value - 1;
        if (slots[i] != expected) {
          errors++;
          printf_lite("slot %ld holds %lx at epc %lx (%ld stores done)\n", i, slots[i], epc, done);
        }
      }
    }
    csr_write(CSR_MTIMECMP, csr_read(time) + 400 + (interrupts % 97));
    return epc;
  }
  printf_lite("unexpected trap cause %lx epc %lx\n", cause, epc);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  native_setup();
  csr_write(CSR_MTIMECMP, csr_read(time) + 50);
  csr_set(mie, 1 << 7);
  csr_set(mstatus, MSTATUS_MIE);
  for (uint64_t i = 1; i <= 3000; i++) {
    xlate_regions(slots, i);
  }
  csr_clear(mstatus, MSTATUS_MIE);
  native_off();
  printf_lite("native_commit_regions interrupts %ld inside %ld errors %ld\n", interrupts, inside, errors);
  return errors == 0 && inside > 10 && slots[7] == 3000 ? 0 : 1;
}
