// fwckptnative read right after a rollback to guest mode, for each rollback cause
#include "lib.h"
#include "native.h"
#include "lod_csr.h"

// Each translation commits once and then rolls back to its resume label. The
// guest code there reads fwckptnative before anything else, and so does the
// trap vector when the cause traps.
#define CASE_CODE(name, first) \
  "  .balign 64\n" \
  "  .globl " #name "\n" \
  #name ":\n" \
  "  addi a3, a3, 1\n" \
  "  .globl " #name "_resume\n" \
  #name "_resume:\n" \
  first \
  "  csrr t6, 0x7e9\n" \
  "  csrr t5, 0x7e9\n" \
  "  csrr t4, 0x7e9\n" \
  "  ret\n"

// Guest versions. After the fault the trap vector's reads come first.
asm(
  "  .text\n"
  CASE_CODE(ckpt_alias, "")
  CASE_CODE(ckpt_fault, "  ld t3, 0(a2)\n")
  CASE_CODE(ckpt_illegal, "")
  CASE_CODE(ckpt_device, "")
  CASE_CODE(ckpt_interrupt, "")
  CASE_CODE(ckpt_runahead, "  ld t2, 0(a2)\n")
  "  .balign 64\n"
  "  .globl ckpt_trap\n"
  "ckpt_trap:\n"
  "  csrr t6, 0x7e9\n"
  "  csrr t5, 0x7e9\n"
  "  j trap_entry\n");

extern char ckpt_alias[], ckpt_fault[], ckpt_illegal[], ckpt_device[], ckpt_interrupt[], ckpt_runahead[];
extern char ckpt_trap[];

#define CALLS           8
#define UNREAD          0x5a5aul
#define FAULT_ADDRESS   (1ul << 40)
#define LINE_BASE       0x81000000ul
#define INTERRUPT_MSI   ((1ul << 63) | 3)
#define INTERRUPT_MEI   ((1ul << 63) | 11)
#define MIE_MSIE        (1ul << 3)
#define MIE_MEIE        (1ul << 11)

enum { CASE_PLAIN, CASE_INTERRUPT, CASE_RUNAHEAD };

struct rollback_case {
  const char *name;
  char *entry;
  int kind;
  int traps;
};

static uint64_t buffer[4];
static volatile uint64_t trap_count;
static volatile uint64_t trap_cause;
static volatile uint64_t trap_reads[2];

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  trap_count++;
  trap_cause = cause;
  trap_reads[0] = regs[31];
  trap_reads[1] = regs[30];
  if (cause == INTERRUPT_MSI) {
    dev_write(DEV_MSIP, 0);
    (void)dev_read(DEV_MSIP);
    return epc;
  }
  if (cause == INTERRUPT_MEI) {
    dev_write(DEV_MEIP, 0);
    (void)dev_read(DEV_MEIP);
    return epc;
  }
  if (cause == 5 && tval == FAULT_ADDRESS) {
    return epc + 4;
  }
  printf_lite("fwckpt_rollback: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(50);
}

// One call; interrupts are enabled only here, and the call waits a bounded
// time for one to arrive
static void __attribute__((noinline, noclone)) call_case(char *entry, uint64_t address, int wait,
                                                         uint64_t reads[3])
{
  register uint64_t pointer asm("a1") = (uint64_t)buffer;
  register uint64_t argument asm("a2") = address;
  register uint64_t marker asm("a3") = 0;
  register uint64_t first asm("t6") = UNREAD;
  register uint64_t second asm("t5") = UNREAD;
  register uint64_t third asm("t4") = UNREAD;
  uint64_t before = trap_count;
  asm volatile (
    "  beqz %[wait], 1f\n"
    "  csrsi mstatus, 8\n"
    "1:\n"
    "  jalr ra, 0(%[entry])\n"
    "  beqz %[wait], 3f\n"
    "  li t0, 3000\n"
    "2:\n"
    "  ld t1, 0(%[count])\n"
    "  bne t1, %[before], 3f\n"
    "  addi t0, t0, -1\n"
    "  bnez t0, 2b\n"
    "3:\n"
    "  csrci mstatus, 8\n"
    : "+r"(pointer), "+r"(argument), "+r"(marker), "+r"(first), "+r"(second), "+r"(third)
    : [entry] "r"(entry), [wait] "r"(wait), [count] "r"(&trap_count), [before] "r"(before)
    : "ra", "t0", "t1", "t2", "t3", "a0", "a4", "a5", "memory");
  reads[0] = first;
  reads[1] = second;
  reads[2] = third;
}

static int next_line;

int main(void)
{
  static const struct rollback_case cases[] = {
    {"alias fault", ckpt_alias, CASE_PLAIN, 0},
    {"exception", ckpt_fault, CASE_PLAIN, 1},
    {"illegal bundle", ckpt_illegal, CASE_PLAIN, 0},
    {"device access", ckpt_device, CASE_PLAIN, 0},
    {"interrupt", ckpt_interrupt, CASE_INTERRUPT, 1},
    {"runahead exit on an interrupt", ckpt_runahead, CASE_RUNAHEAD, 1},
  };
  int failures = 0;

  native_setup();
  csr_write(mtvec, (uint64_t)ckpt_trap);
  csr_set(mie, MIE_MSIE | MIE_MEIE);

  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    const struct rollback_case *c = &cases[i];
    if (c->kind == CASE_RUNAHEAD) {
      lod_csr_write(LOD_CSR_DBTMISSTIMER, 8);
      lod_csr_write(LOD_CSR_DBTCTRL, NATIVE_DBTCTRL | LOD_DBTCTRL_RUNAHEAD);
    }
    for (int call = 0; call < CALLS; call++) {
      uint64_t address = 0;
      uint64_t reads[3];
      if (c->entry == ckpt_fault) {
        address = FAULT_ADDRESS;
      } else if (c->entry == ckpt_device) {
        address = DEV_SCRATCH;
      } else if (c->kind == CASE_INTERRUPT) {
        dev_write(DEV_DELAY, 300);
        dev_write(DEV_DELAY_MASK, IRQ_LINE_MSI);
      } else if (c->kind == CASE_RUNAHEAD) {
        // A fresh line each call, offset by a device read, which runahead
        // never makes, so that no earlier episode prefetches it
        address = LINE_BASE + 4096ul * (uint64_t)next_line++ + dev_read(DEV_SCRATCH);
        dev_write(DEV_RUNAHEAD_DELAY, 2);
        dev_write(DEV_RUNAHEAD_MASK, IRQ_LINE_MEI);
      }
      uint64_t traps_before = trap_count;
      trap_reads[0] = UNREAD;
      trap_reads[1] = UNREAD;
      call_case(c->entry, address, c->kind != CASE_PLAIN, reads);
      uint64_t traps = trap_count - traps_before;

      int read_ok = reads[0] == 1 && reads[1] == 1 && reads[2] == 1;
      int trap_ok = traps == (uint64_t)c->traps && (!c->traps || (trap_reads[0] == 1 && trap_reads[1] == 1));
      if (!(read_ok && trap_ok)) {
        failures++;
        printf_lite("fwckpt_rollback: %s, call %d: reads %lx %lx %lx; %lu traps (cause %lx) reading %lx %lx\n",
                    c->name, call, reads[0], reads[1], reads[2], traps, trap_cause, trap_reads[0], trap_reads[1]);
      }
    }
    if (c->kind == CASE_RUNAHEAD) {
      lod_csr_write(LOD_CSR_DBTCTRL, NATIVE_DBTCTRL);
    }
  }

  csr_clear(mie, MIE_MSIE | MIE_MEIE);
  native_off();
  printf_lite("fwckpt_rollback: %d failed\n", failures);
  return failures ? 2 : 0;
}
