// Timer, software and external interrupts in M-mode and delegated to S-mode,
// raised at known points and at random; the handlers record what arrived
#include "lib.h"

#define CAUSE_INTERRUPT (1ul << 63)
#define MIE_MSIE (1ul << 3)
#define MIE_MTIE (1ul << 7)
#define MIE_MEIE (1ul << 11)
#define MIE_SSIE (1ul << 1)
#define MIE_STIE (1ul << 5)
#define MIE_SEIE (1ul << 9)
#define MENVCFG_STCE (1ul << 63)

static volatile uint64_t count[16];
static volatile uint64_t supervisor_count[16];
static volatile uint64_t other_traps;
static volatile uint64_t machine_resume;
static volatile uint64_t machine_stack;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (!(cause & CAUSE_INTERRUPT)) {
    if (cause == 9) {
      // ECALL from S ends the supervisor part: back to M after the mret
      csr_set(mstatus, MSTATUS_MPP);
      regs[2] = machine_stack;
      return machine_resume;
    }
    other_traps++;
    printf_lite("interrupts: exception %lx at %lx\n", cause, epc);
    exit(90);
  }
  uint64_t code = cause & 0xf;
  count[code]++;
  switch (code) {
    case 3:
      dev_write(DEV_MSIP, 0);
      (void)dev_read(DEV_MSIP);
      break;
    case 7:
      csr_write(CSR_MTIMECMP, ~0ul);
      break;
    case 11:
      dev_write(DEV_MEIP, 0);
      (void)dev_read(DEV_MEIP);
      break;
    default:
      printf_lite("interrupts: unexpected machine interrupt %lu\n", code);
      exit(91);
  }
  return epc;
}

uint64_t handle_strap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (!(cause & CAUSE_INTERRUPT)) {
    printf_lite("interrupts: supervisor exception %lx at %lx\n", cause, epc);
    exit(92);
  }
  uint64_t code = cause & 0xf;
  supervisor_count[code]++;
  if (code == 5) {
    csr_write(CSR_STIMECMP, ~0ul);
  } else if (code == 9) {
    dev_write(DEV_SEIP, 0);
    (void)dev_read(DEV_SEIP);
  } else {
    exit(93);
  }
  return epc;
}

static int wait_for(volatile uint64_t *counter, uint64_t target)
{
  for (int spin = 0; spin < 20000; spin++) {
    if (*counter >= target) {
      return 1;
    }
  }
  return 0;
}

static volatile uint64_t workload_seed = 12345;
static volatile uint64_t workload_trace[64];

// Kept out of line and tied to volatile data, so both calls really run
__attribute__((noinline)) static uint64_t workload(int rounds)
{
  uint64_t x = workload_seed;
  uint64_t sum = 0;
  for (int i = 0; i < rounds; i++) {
    x = x * 6364136223846793005ul + 1442695040888963407ul;
    sum += (x >> 33) ^ (sum << 3);
    sum -= x % 97;
    workload_trace[i & 63] = sum;
  }
  return sum;
}

static void supervisor_part(void)
{
  csr_set(sie, MIE_SEIE | MIE_STIE);
  csr_set(sstatus, MSTATUS_SIE);
  dev_write(DEV_DELAY, 50);
  dev_write(DEV_DELAY_MASK, IRQ_LINE_SEI);
  check(wait_for(&supervisor_count[9], 1), 20);
  csr_write(CSR_STIMECMP, csr_read(time) + 20);
  check(wait_for(&supervisor_count[5], 1), 21);
  csr_clear(sstatus, MSTATUS_SIE);
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  csr_write(CSR_MTIMECMP, ~0ul);
  csr_write(mie, MIE_MSIE | MIE_MTIE | MIE_MEIE);
  csr_set(mstatus, MSTATUS_MIE);

  // Software interrupt from a device write
  dev_write(DEV_MSIP, 1);
  check(wait_for(&count[3], 1), 2);

  // Timer compare
  csr_write(CSR_MTIMECMP, csr_read(time) + 30);
  check(wait_for(&count[7], 1), 3);

  // External line raised after a delay
  dev_write(DEV_DELAY, 200);
  dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
  check(wait_for(&count[11], 1), 4);
  check(count[3] == 1 && count[7] == 1 && count[11] == 1, 5);

  // Masked interrupts stay pending until enabled
  csr_clear(mstatus, MSTATUS_MIE);
  dev_write(DEV_MSIP, 1);
  (void)dev_read(DEV_MSIP);
  for (int i = 0; i < 200; i++) {
    asm volatile ("nop");
  }
  check(count[3] == 1, 6);
  check((csr_read(mip) & MIE_MSIE) != 0, 7);
  csr_set(mstatus, MSTATUS_MIE);
  check(wait_for(&count[3], 2), 8);

  // Delegated supervisor external and timer interrupts
  csr_write(mideleg, MIE_SEIE | MIE_STIE);
  csr_set(0x30a, MENVCFG_STCE);
  csr_set(mcounteren, 2);
  csr_write(CSR_STIMECMP, ~0ul);
  csr_write(stvec, strap_entry);
  csr_write(sscratch, csr_read(mscratch) - 1024);
  asm volatile (
    "  li t0, %0\n"
    "  csrc mstatus, t0\n"
    "  li t0, %1\n"
    "  csrs mstatus, t0\n"
    "  csrw mepc, %2\n"
    "  la t0, 1f\n"
    "  sd t0, 0(%3)\n"
    "  sd sp, 0(%4)\n"
    "  mret\n"
    "1:\n"
    :: "i"(MSTATUS_MPP), "i"(0x800), "r"(supervisor_part), "r"(&machine_resume),
       "r"(&machine_stack)
    : "t0", "ra", "memory");

  // Random arrivals during a computation must not change its result
  csr_set(mstatus, MSTATUS_MIE);
  uint64_t quiet = workload(1500);
  uint64_t before = count[3] + count[11];
  dev_write(DEV_RANDOM_MASK, IRQ_LINE_MSI | IRQ_LINE_MEI);
  uint64_t noisy = workload(1500);
  dev_write(DEV_RANDOM_MASK, 0);
  (void)dev_read(DEV_RANDOM_MASK);
  check(quiet == noisy, 9);
  uint64_t arrived = count[3] + count[11] - before;
  printf_lite("interrupts: %lu random arrivals, machine %lu/%lu/%lu, supervisor %lu/%lu\n",
              arrived, count[3], count[7], count[11], supervisor_count[9], supervisor_count[5]);
  check(arrived > 0, 10);
  return 0;
}
