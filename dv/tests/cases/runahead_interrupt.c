// Interrupts arriving while runahead is active, in guest mode: on the cycle
// of entry, in mid-episode and around the cycle the miss returns. Runahead
// must end and the interrupt must be taken with mepc (or sepc) at the held
// load, which then re-executes with the right value.
#include "lib.h"
#include "lod_csr.h"
#include "supervisor.h"

#define RUNS 40
#define WORDS 8
#define TIMER 24

// Initialized lines, so each first use misses to memory
asm(
  "  .data\n"
  "  .balign 64\n"
  "  .globl lines\n"
  "lines:\n"
  "  .set index, 0\n"
  "  .rept 3 * 40 * 8\n"
  "  .dword index * 0x1000193 + 0x3c3c0000\n"
  "  .set index, index + 1\n"
  "  .endr\n"
  "  .text\n");

extern uint64_t lines[3 * RUNS][WORDS];
extern char held_load[];

static volatile uint64_t interrupts;
static volatile uint64_t interrupt_epc;
static volatile uint64_t interrupt_cause;

static void take(uint64_t cause, uint64_t epc)
{
  interrupts++;
  interrupt_epc = epc;
  interrupt_cause = cause;
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == ((1ull << 63) | 11)) {
    take(cause, epc);
    dev_write(DEV_MEIP, 0);
    (void)dev_read(DEV_MEIP);
    return epc;
  }
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("runahead_interrupt: trap cause %lx epc %lx\n", cause, epc);
  exit(60);
}

uint64_t handle_strap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause == ((1ull << 63) | 9)) {
    take(cause, epc);
    dev_write(DEV_SEIP, 0);
    (void)dev_read(DEV_SEIP);
    return epc;
  }
  printf_lite("runahead_interrupt: supervisor trap cause %lx epc %lx\n", cause, epc);
  exit(61);
}

// The held load misses and waits in W; the loads behind it miss too, so
// runahead has work while it lasts. A fence in front keeps the held load at
// the start of its bundle.
__attribute__((noinline)) static uint64_t kernel(uint64_t *first, uint64_t *second, uint64_t *third)
{
  uint64_t a, b, c;
  asm volatile (
    "  fence\n"
    "  .globl held_load\n"
    "held_load:\n"
    "  ld %[a], 0(%[first])\n"
    "  ld %[b], 8(%[second])\n"
    "  addi %[c], %[a], 7\n"
    "  ld %[third], 16(%[third])\n"
    "  xor %[c], %[c], %[b]\n"
    "  add %[c], %[c], %[third]\n"
    : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c), [third] "+r"(third)
    : [first] "r"(first), [second] "r"(second)
    : "memory");
  return c;
}

static uint64_t expected_value(int run)
{
  uint64_t a = (uint64_t)(3 * run * WORDS) * 0x1000193 + 0x3c3c0000;
  uint64_t b = (uint64_t)((3 * run + 1) * WORDS + 1) * 0x1000193 + 0x3c3c0000;
  uint64_t c = (uint64_t)((3 * run + 2) * WORDS + 2) * 0x1000193 + 0x3c3c0000;
  return ((a + 7) ^ b) + c;
}

static int run_next;

static int in_runahead;
static int supervisor_mode;

// One episode with the line raised `delay` cycles after entry. Returns the
// bench's status word of the raise.
static uint64_t episode(uint64_t delay, uint64_t line_mask)
{
  int run = run_next++;
  if (run >= RUNS) {
    exit(62);
  }
  uint64_t before = interrupts;
  if (line_mask != 0) {
    dev_write(DEV_RUNAHEAD_DELAY, delay);
    dev_write(DEV_RUNAHEAD_MASK, line_mask);
    (void)dev_read(DEV_RUNAHEAD_MASK);
  }
  // The status reads zero here. Runahead never reads a device, so an earlier
  // episode that runs on into this code cannot prefetch the lines.
  uint64_t offset = dev_read(DEV_RUNAHEAD_STATUS);
  uint64_t value = kernel(lines[3 * run] + offset, lines[3 * run + 1] + offset,
                          lines[3 * run + 2] + offset);
  if (value != expected_value(run)) {
    printf_lite("runahead_interrupt: run %d delay %lu value %lx expected %lx\n", run, delay,
                value, expected_value(run));
    exit(63);
  }
  if (line_mask == 0) {
    return 0;
  }

  // Wait for the interrupt in case it was raised after the kernel
  for (int i = 0; i < 2000 && interrupts == before; i++) {
    asm volatile ("nop");
  }
  uint64_t status = dev_read(DEV_RUNAHEAD_STATUS);
  if (interrupts != before + 1) {
    printf_lite("runahead_interrupt: run %d delay %lu: %lu interrupts\n", run, delay,
                interrupts - before);
    exit(64);
  }
  if (status & 2) {
    in_runahead++;
    if (interrupt_epc != (uint64_t)held_load) {
      printf_lite("runahead_interrupt: run %d delay %lu raised in runahead (%lu cycles before "
                  "its end), epc %lx, held load at %lx\n", run, delay, status >> 32,
                  interrupt_epc, (uint64_t)held_load);
      exit(supervisor_mode ? 66 : 65);
    }
  }
  return status;
}

static void supervisor_runs(void)
{
  supervisor_mode = 1;
  uint64_t status = episode(0, IRQ_LINE_SEI);
  status |= episode(5, IRQ_LINE_SEI);
  if (!(status & 2)) {
    exit(67);
  }
  asm volatile ("ecall");
}

int main(void)
{
  lod_csr_write(LOD_CSR_DBTMISSTIMER, TIMER);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  csr_set(mie, 1ull << 11);
  csr_set(mstatus, MSTATUS_MIE);

  // Calibration: the episode length without an interrupt
  episode(0, 0);
  uint64_t length = dev_read(DEV_RUNAHEAD_LENGTH);
  episode(0, 0);
  uint64_t length_again = dev_read(DEV_RUNAHEAD_LENGTH);
  printf_lite("runahead_interrupt: episodes of %lu and %lu cycles\n", length, length_again);
  if (length < 16 || length != length_again) {
    exit(70);
  }

  // Entry, early and mid-episode: runahead must end within a few cycles
  static const uint64_t early[] = {0, 1, 2, 3, 4, 6, 10};
  for (unsigned i = 0; i < sizeof(early) / sizeof(early[0]); i++) {
    uint64_t status = episode(early[i], IRQ_LINE_MEI);
    if (!(status & 2) || (status >> 32) > 8) {
      printf_lite("runahead_interrupt: delay %lu status %lx\n", early[i], status);
      exit(71);
    }
  }
  uint64_t status = episode(length / 2, IRQ_LINE_MEI);
  if (!(status & 2) || (status >> 32) > 8) {
    printf_lite("runahead_interrupt: mid-episode status %lx\n", status);
    exit(72);
  }

  // Around the return of the miss: every delay from four cycles before the
  // calibrated end to two after
  for (uint64_t delay = length - 5; delay <= length + 1; delay++) {
    uint64_t s = episode(delay, IRQ_LINE_MEI);
    printf_lite("runahead_interrupt: delay %lu status %lx\n", delay, s);
  }

  // The same in S-mode with the supervisor external interrupt delegated
  csr_clear(mstatus, MSTATUS_MIE);
  csr_write(stvec, strap_entry);
  csr_write(sscratch, csr_read(mscratch) - 1024);
  csr_set(mideleg, 1ull << 9);
  csr_set(mie, 1ull << 9);
  csr_set(sstatus, MSTATUS_SIE);
  enter_supervisor(supervisor_runs);

  printf_lite("runahead_interrupt: %d interrupts raised in runahead\n", in_runahead);
  check(in_runahead >= 10, 73);
  return 0;
}
