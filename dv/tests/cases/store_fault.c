// Store and AMO access faults: addresses beyond the physical range, precise,
// with nothing written and the older store of a pair kept
#include "lib.h"

#define FAR_ADDRESS 0x10000000000ul
#define HIGH_ADDRESS 0xffffffff80001000ul

static volatile uint64_t fault_count;
static volatile uint64_t causes[16];
static volatile uint64_t tvals[16];
static volatile uint64_t epcs[16];
static uint64_t good[8];

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if ((cause >> 63) == 0 && (cause == 5 || cause == 7) && fault_count < 16) {
    causes[fault_count] = cause;
    tvals[fault_count] = tval;
    epcs[fault_count] = epc;
    fault_count++;
    uint16_t low = *(uint16_t *)epc;
    return epc + ((low & 3) == 3 ? 4 : 2);
  }
  printf_lite("store_fault: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

// Each probe gives the PC of its faulting instruction
#define PROBE(insn, address, value) ({                                      \
  uint64_t pc_;                                                             \
  asm volatile ("la %0, 1f\n1: " insn "\n"                                  \
                : "=&r"(pc_) : "r"(address), "r"(value) : "t0", "memory"); \
  pc_; })

static void expect(int index, uint64_t cause, uint64_t tval, uint64_t pc, int code)
{
  if (fault_count <= (uint64_t)index || causes[index] != cause || tvals[index] != tval
      || epcs[index] != pc) {
    printf_lite("store_fault: fault %d cause %lx tval %lx epc %lx, expected %lx %lx %lx\n", index,
                causes[index], tvals[index], epcs[index], cause, tval, pc);
    exit(code);
  }
}

int main(void)
{
  uint64_t pc;

  pc = PROBE("sd %2, 0(%1)", FAR_ADDRESS, 0x1111ul);
  expect(0, 7, FAR_ADDRESS, pc, 2);
  pc = PROBE("sb %2, 3(%1)", HIGH_ADDRESS, 0x22ul);
  expect(1, 7, HIGH_ADDRESS + 3, pc, 3);
  pc = PROBE("amoadd.d t0, %2, (%1)", FAR_ADDRESS + 8, 0x33ul);
  expect(2, 7, FAR_ADDRESS + 8, pc, 4);
  pc = PROBE("amoswap.w t0, %2, (%1)", HIGH_ADDRESS + 4, 0x44ul);
  expect(3, 7, HIGH_ADDRESS + 4, pc, 5);
  pc = PROBE("ld t0, 0(%1)", FAR_ADDRESS + 16, 0x55ul);
  expect(4, 5, FAR_ADDRESS + 16, pc, 6);

  // A good store paired with a faulting one: the first lands, the second traps
  uint64_t second;
  asm volatile ("la %0, 1f\n  sd %2, 0(%1)\n1: sd %2, 0(%3)\n"
                : "=&r"(second) : "r"(&good[0]), "r"(0x6666ul), "r"(FAR_ADDRESS + 24) : "memory");
  expect(5, 7, FAR_ADDRESS + 24, second, 7);
  check(good[0] == 0x6666, 8);

  // A faulting store followed by a store to the same good word
  asm volatile ("sd %1, 0(%2)\n  sd %1, 8(%0)\n" :: "r"(&good[0]), "r"(0x7777ul), "r"(FAR_ADDRESS)
                : "memory");
  expect(6, 7, FAR_ADDRESS, epcs[6], 9);
  check(good[1] == 0x7777 && good[0] == 0x6666, 10);
  check(fault_count == 7, 11);
  printf_lite("store_fault: %lu faults\n", fault_count);
  return 0;
}
