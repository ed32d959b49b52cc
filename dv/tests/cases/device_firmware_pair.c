// Device loads in firmware bundles: two device loads in one bundle, a device
// load whose LS1 load waits for a store drain or for a refill while an
// interrupt rises, and a device load beside a store. The firmware is in
// device_firmware_pair.nat.
#include "lib.h"
#include "native.h"

#define CSR_DBTUINTVEC 0x7c9
#define CSR_DBTFWVEC   0x7ca
#define CSR_DBTSTATUS  0x7cb

#define FIRMWARE_ENTRY     0x80380000ul
#define FIRMWARE_EXCEPTION 0x80380200ul
#define PAIR_BOTH          0x80380400ul
#define PAIR_SPLIT         0x80380500ul
#define PAIR_STORE         0x80380600ul
#define PAIR_BOTH_GUEST    0x80380700ul

#define NONE (~0ul)
#define TC_BYTES 0x100000ul
#define CAUSE_INTERRUPT (1ul << 63)
#define MIE_MTIE (1ul << 7)
#define MIE_MEIE (1ul << 11)
#define BUSERR 1ul
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_ILLEGAL_BUNDLE 33

#define LINES 160
#define ERROR_LINES 8
#define PATTERN_BASE 0x1357000000000000
#define PATTERN_STEP 0x10001
#define SCRATCH_VALUE 0x5ca1ab1e0000beeful
#define REPORTS 16

// The interrupt sweep: arrivals OFFSET_STEP cycles apart from the arming
// write. The timer compare is set TIMER_LEAD cycles further ahead, so that
// the first arrivals of both kinds fall just before the firmware entry.
#define OFFSETS 60
#define OFFSET_STEP 6
#define TIMER_LEAD 24
#define MIN_DURING 4

enum { R_REQUEST, R_LS0, R_LS1, R_CAUSE, R_TVAL, R_PC, R_MIP_BEFORE, R_MIP_AFTER, R_MIP_END, R_RESUME,
       R_WORDS };
enum { KIND_MEI, KIND_MTI, KINDS };

// Lines that loads refill: a pattern that no store changes but the drain
// cases' own, and lines that the bus answers with SLVERR
asm(
  "  .section .data.pair_lines, \"aw\"\n"
  "  .balign 64\n"
  "  .globl pair_lines\n"
  "pair_lines:\n"
  "  .set pattern, " XSTR(PATTERN_BASE) "\n"
  "  .rept " XSTR(LINES) " * 8\n"
  "  .quad pattern\n"
  "  .set pattern, pattern + " XSTR(PATTERN_STEP) "\n"
  "  .endr\n"
  "  .balign 64\n"
  "  .globl pair_error_lines\n"
  "pair_error_lines:\n"
  "  .zero " XSTR(ERROR_LINES) " * 64\n"
  "  .globl pair_error_last\n"
  "  .set pair_error_last, pair_error_lines + " XSTR(ERROR_LINES) " * 64 - 1\n"
  "  .text\n");
extern volatile uint64_t pair_lines[LINES * 8];
extern volatile uint64_t pair_error_lines[ERROR_LINES * 8];

// Two device loads paired in guest mode; the jump starts a new bundle
asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 64\n"
  "  .globl guest_pair\n"
  "guest_pair:\n"
  "  j 1f\n"
  "1:\n"
  "  ld t1, 0(a0)\n"
  "  ld t2, 0(a1)\n"
  "  sd t1, 0(a2)\n"
  "  sd t2, 8(a2)\n"
  "  ret\n"
  "  .option pop\n");
void guest_pair(uint64_t first, uint64_t second, volatile uint64_t *values);

// The software micro-interrupt, taken at the next commit point after the
// CSR write, so that fwresumepc lies between enter_resume_low and
// enter_resume_high unless an interrupt was taken first
asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .globl enter_firmware\n"
  "enter_firmware:\n"
  "  csrw 0x7cc, a0\n"
  "  .globl enter_resume_low\n"
  "enter_resume_low:\n"
  "  nop\n"
  "  nop\n"
  "  fence\n"
  "  .globl enter_resume_high\n"
  "enter_resume_high:\n"
  "  ret\n"
  "  .option pop\n");
void enter_firmware(uint64_t routine);
extern char enter_resume_low[], enter_resume_high[];

volatile uint64_t pair_args[4] __attribute__((aligned(64)));
volatile uint64_t pair_results[16] __attribute__((aligned(64)));
static volatile uint64_t store_word[8] __attribute__((aligned(64)));
static volatile uint64_t guest_values[2];

static volatile uint64_t taken[KINDS];
static volatile uint64_t last_epc[KINDS];
static volatile uint64_t traps_in_range;
static int failed;
static int line_next;

static const uint64_t mip_bits[KINDS] = {MIE_MEIE, MIE_MTIE};
static const char kind_names[KINDS][4] = {"MEI", "MTI"};

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  int kind = cause == (CAUSE_INTERRUPT | 11) ? KIND_MEI : cause == (CAUSE_INTERRUPT | 7) ? KIND_MTI : -1;
  if (kind < 0) {
    printf_lite("device_firmware_pair: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
    exit(90);
  }
  taken[kind]++;
  last_epc[kind] = epc;
  if (epc >= NATIVE_TC_BASE && epc < NATIVE_TC_BASE + TC_BYTES) {
    traps_in_range++;
  }
  if (kind == KIND_MEI) {
    dev_write(DEV_MEIP, 0);
    (void)dev_read(DEV_MEIP);
  } else {
    csr_write(CSR_MTIMECMP, ~0ul);
  }
  return epc;
}

// Counts a failure, and tells whether it is among the first ones printed
static int report(void)
{
  return failed++ < REPORTS;
}

#define FAIL(...) do { if (report()) { printf_lite(__VA_ARGS__); } } while (0)

// Device reads between open and close: the counter's own, and every read of
// the device but the read-count and log registers
struct window {
  uint64_t counter_before;
  uint64_t counter_reads;
  uint64_t reads;
  uint64_t log;
};

static void window_open(struct window *w)
{
  w->counter_before = dev_read(DEV_COUNTER);
  w->reads = dev_read(DEV_READ_COUNT);
}

static void window_close(struct window *w)
{
  uint64_t reads = dev_read(DEV_READ_COUNT);
  w->log = dev_read(DEV_READ_LOG);
  w->counter_reads = dev_read(DEV_COUNTER) - w->counter_before - 1;
  w->reads = reads - w->reads;
}

static void prepare(uint64_t ls0, uint64_t ls1, uint64_t data, uint64_t store)
{
  for (int i = 0; i < R_WORDS; i++) {
    pair_results[i] = NONE;
  }
  pair_args[0] = ls0;
  pair_args[1] = ls1;
  pair_args[2] = data;
  pair_args[3] = store;
  asm volatile ("fence" ::: "memory");
}

static int resumed_in_enter(void)
{
  uint64_t resume = pair_results[R_RESUME];
  return resume >= (uint64_t)enter_resume_low && resume <= (uint64_t)enter_resume_high;
}

// The firmware's record against a retired bundle (cause NONE) or a
// firmware exception at the bundle under test
static void outcome(const char *name, uint64_t routine, uint64_t cause, uint64_t tval, uint64_t ls0,
                    uint64_t ls1)
{
  int good = pair_results[R_REQUEST] == routine && pair_results[R_CAUSE] == cause
             && pair_results[R_LS0] == ls0 && pair_results[R_LS1] == ls1;
  if (cause != NONE) {
    good = good && pair_results[R_TVAL] == tval && pair_results[R_PC] == routine;
  }
  if (!good && report()) {
    printf_lite("device_firmware_pair: %s: firmware %lx, cause %lx tval %lx pc %lx, loads %lx %lx; "
                "expected cause %lx tval %lx, loads %lx %lx\n", name, pair_results[R_REQUEST],
                pair_results[R_CAUSE], pair_results[R_TVAL], pair_results[R_PC], pair_results[R_LS0],
                pair_results[R_LS1], cause, tval, ls0, ls1);
  }
}

static void reads(const char *name, const struct window *w, uint64_t count, uint64_t log, uint64_t counter)
{
  uint64_t mask = count == 0 ? 0 : (1ul << (12 * count)) - 1;
  if (w->reads != count || (w->log & mask) != log || w->counter_reads != counter) {
    FAIL("device_firmware_pair: %s: %lu device reads, log %lx, %lu counter reads, expected %lu\n", name,
         w->reads, w->log, w->counter_reads, count);
  }
}

static uint64_t offset_of(uint64_t address)
{
  return address & 0xfff;
}

// Rule of one device a bundle: with device loads in LS0 and LS1 the bundle
// is illegal at LS1 and neither is read; in two bundles, or paired in guest
// mode, both are read once and in order
static void one_device(void)
{
  const uint64_t counter = DEV_COUNTER;
  const uint64_t scratch = DEV_SCRATCH + 16;
  const uint64_t pairs[3][2] = {{counter, scratch}, {scratch, counter}, {counter, counter}};
  const char *names[3] = {"counter and scratch", "scratch and counter", "counter twice"};
  struct window w;

  dev_write(scratch, SCRATCH_VALUE);
  for (int i = 0; i < 3; i++) {
    uint64_t ls0 = pairs[i][0];
    uint64_t ls1 = pairs[i][1];
    uint64_t log = (offset_of(ls0) << 12) | offset_of(ls1);
    uint64_t counter_loads = (ls0 == counter) + (ls1 == counter);

    // One bundle, native class
    prepare(ls0, ls1, 0, 0);
    window_open(&w);
    enter_firmware(PAIR_BOTH);
    window_close(&w);
    outcome(names[i], PAIR_BOTH, CAUSE_ILLEGAL_BUNDLE, ls1, NONE, NONE);
    reads(names[i], &w, 0, 0, 0);

    // Two bundles
    prepare(ls0, ls1, 0, 0);
    window_open(&w);
    enter_firmware(PAIR_SPLIT);
    window_close(&w);
    uint64_t first = ls0 == counter ? w.counter_before + 1 : SCRATCH_VALUE;
    uint64_t second = ls1 == counter ? w.counter_before + 1 + (ls0 == counter) : SCRATCH_VALUE;
    outcome(names[i], PAIR_SPLIT, NONE, 0, first, second);
    reads(names[i], &w, 2, log, counter_loads);

    // Guest pair
    guest_values[0] = NONE;
    guest_values[1] = NONE;
    window_open(&w);
    guest_pair(ls0, ls1, guest_values);
    window_close(&w);
    first = ls0 == counter ? w.counter_before + 1 : SCRATCH_VALUE;
    second = ls1 == counter ? w.counter_before + 1 + (ls0 == counter) : SCRATCH_VALUE;
    if (guest_values[0] != first || guest_values[1] != second) {
      FAIL("device_firmware_pair: %s: guest pair loaded %lx %lx, expected %lx %lx\n", names[i],
           guest_values[0], guest_values[1], first, second);
    }
    reads(names[i], &w, 2, log, counter_loads);
  }

  // One bundle, guest class
  prepare(counter, scratch, 0, 0);
  window_open(&w);
  enter_firmware(PAIR_BOTH_GUEST);
  window_close(&w);
  outcome("guest-class pair", PAIR_BOTH_GUEST, CAUSE_ILLEGAL_BUNDLE, scratch, NONE, NONE);
  reads("guest-class pair", &w, 0, 0, 0);
}

static uint64_t fresh_line(void)
{
  if (line_next >= LINES) {
    printf_lite("device_firmware_pair: out of lines\n");
    exit(92);
  }
  return line_next++;
}

// LS1 load behind an older bundle's store to half of its doubleword, so that
// it waits for the drain, and the drain's refill is slow. On an error the
// store is dropped and the load faults; the device must not be read.
static void drain(void)
{
  struct window w;
  for (int round = 0; round < 4; round++) {
    uint64_t half = 4 * (round & 1);
    uint64_t data = 0x2468ace0ul + round;
    if (round < 2) {
      uint64_t line = fresh_line();
      uint64_t index = line * 8 + 2 * round + 1;
      uint64_t address = (uint64_t)&pair_lines[index];
      uint64_t value = PATTERN_BASE + index * PATTERN_STEP;
      uint64_t merged = half ? (value & 0xfffffffful) | (data << 32) : (value & ~0xfffffffful) | data;
      prepare(DEV_COUNTER, address, data, address + half);
      window_open(&w);
      enter_firmware(PAIR_BOTH);
      window_close(&w);
      outcome("drain", PAIR_BOTH, NONE, 0, w.counter_before + 1, merged);
      reads("drain", &w, 1, offset_of(DEV_COUNTER), 1);
      if (pair_lines[index] != merged) {
        FAIL("device_firmware_pair: drain: memory %lx, expected %lx\n", pair_lines[index], merged);
      }
    } else {
      uint64_t address = (uint64_t)&pair_error_lines[(round - 2) * 8 + 3];
      csr_write(CSR_DBTSTATUS, 0);
      prepare(DEV_COUNTER, address, data, address + half);
      window_open(&w);
      enter_firmware(PAIR_BOTH);
      window_close(&w);
      uint64_t status = csr_read(CSR_DBTSTATUS);
      csr_write(CSR_DBTSTATUS, 0);
      outcome("drain error", PAIR_BOTH, CAUSE_LOAD_ACCESS, address, NONE, NONE);
      reads("drain error", &w, 0, 0, 0);
      if (!(status & BUSERR)) {
        FAIL("device_firmware_pair: drain error: dbtstatus %lx, the store's refill error not seen\n", status);
      }
    }
  }
}

// A device load held for its LS1 load's refill while MEI or MTI rises, swept
// over the wait. Guest interrupts stay pending in firmware context, so the
// bundle ends as it would alone and the interrupt is taken after the
// micro-interrupt return, at fwresumepc when it was pending there.
static uint64_t before_firmware[KINDS][2];
static uint64_t before_bundle[KINDS][2];
static uint64_t during_bundle[KINDS][2];
static uint64_t after_bundle[KINDS][2];
static uint64_t pending_at_return[KINDS];

static void arm(int kind, uint64_t offset)
{
  if (kind == KIND_MEI) {
    dev_write(DEV_DELAY, offset);
    dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
  } else {
    csr_write(CSR_MTIMECMP, csr_read(time) + TIMER_LEAD + offset);
  }
}

static int wait_for(int kind, uint64_t target)
{
  for (int spin = 0; spin < 3000; spin++) {
    if (taken[kind] >= target) {
      return 1;
    }
  }
  return 0;
}

static void refill_round(int kind, int error, uint64_t offset, int armed)
{
  static const char *names[2][2] = {{"MEI refill", "MEI refill error"}, {"MTI refill", "MTI refill error"}};
  const char *name = names[kind][error];
  struct window w;
  uint64_t index;
  uint64_t address;
  uint64_t target = taken[kind] + 1;

  if (error) {
    index = (offset / OFFSET_STEP) % (ERROR_LINES * 8);
    address = (uint64_t)&pair_error_lines[index];
  } else {
    index = fresh_line() * 8 + (offset / OFFSET_STEP) % 8;
    address = (uint64_t)&pair_lines[index];
  }
  prepare(DEV_COUNTER, address, 0, 0);
  window_open(&w);
  if (armed) {
    arm(kind, offset);
  }
  enter_firmware(PAIR_BOTH);
  uint64_t after = dev_read(DEV_COUNTER);
  int arrived = armed ? wait_for(kind, target) : 1;

  if (error) {
    outcome(name, PAIR_BOTH, CAUSE_LOAD_ACCESS, address, NONE, NONE);
  } else {
    outcome(name, PAIR_BOTH, NONE, 0, w.counter_before + 1, PATTERN_BASE + index * PATTERN_STEP);
  }
  if (after != w.counter_before + 1 + !error) {
    FAIL("device_firmware_pair: %s offset %lu: counter %lu after %lu\n", name, offset, after,
         w.counter_before);
  }
  if (!armed) {
    return;
  }

  uint64_t bit = mip_bits[kind];
  if (!arrived || taken[kind] != target) {
    FAIL("device_firmware_pair: %s offset %lu: %lu interrupts taken, expected 1\n", name, offset,
         taken[kind] - (target - 1));
  } else if (resumed_in_enter() && (pair_results[R_MIP_END] & bit)) {
    pending_at_return[kind]++;
    if (last_epc[kind] != pair_results[R_RESUME]) {
      FAIL("device_firmware_pair: %s offset %lu: interrupt pending at the return taken at %lx, "
           "fwresumepc %lx\n", name, offset, last_epc[kind], pair_results[R_RESUME]);
    }
  }
  if (!resumed_in_enter()) {
    before_firmware[kind][error]++;
  } else if (pair_results[R_MIP_BEFORE] & bit) {
    before_bundle[kind][error]++;
  } else if (pair_results[R_MIP_AFTER] & bit) {
    during_bundle[kind][error]++;
  } else {
    after_bundle[kind][error]++;
  }
}

static void interrupt_sweep(void)
{
  csr_write(CSR_MTIMECMP, ~0ul);
  csr_write(mie, MIE_MTIE | MIE_MEIE);
  csr_set(mstatus, MSTATUS_MIE);

  // The routine once in each outcome without an interrupt, so that its
  // code is cached before the sweep
  refill_round(KIND_MEI, 0, 0, 0);
  refill_round(KIND_MEI, 1, 0, 0);

  for (int kind = 0; kind < KINDS; kind++) {
    for (int error = 0; error < 2; error++) {
      for (uint64_t step = 0; step < OFFSETS; step++) {
        refill_round(kind, error, step * OFFSET_STEP, 1);
      }
    }
  }
  csr_clear(mstatus, MSTATUS_MIE);
  csr_write(mie, 0);

  for (int kind = 0; kind < KINDS; kind++) {
    for (int error = 0; error < 2; error++) {
      printf_lite("device_firmware_pair: %s %s: interrupt before the firmware %lu, before the bundle %lu, "
                  "during it %lu, after it %lu\n", kind_names[kind], error ? "refill error" : "refill",
                  before_firmware[kind][error], before_bundle[kind][error], during_bundle[kind][error],
                  after_bundle[kind][error]);
      // The sweep must start before the bundle and end after it
      if (during_bundle[kind][error] < MIN_DURING || before_bundle[kind][error] == 0
          || after_bundle[kind][error] == 0) {
        FAIL("device_firmware_pair: %s: the sweep does not span the refill wait\n", kind_names[kind]);
      }
    }
    printf_lite("device_firmware_pair: %s pending at the micro-interrupt return in %lu rounds\n",
                kind_names[kind], pending_at_return[kind]);
    if (pending_at_return[kind] == 0) {
      FAIL("device_firmware_pair: %s: no interrupt pending at the return\n", kind_names[kind]);
    }
  }
  if (traps_in_range != 0) {
    FAIL("device_firmware_pair: %lu interrupts taken in firmware context\n", traps_in_range);
  }
}

// A device load in LS0 beside a store in LS1: one read, and the store lands
static void beside_store(void)
{
  struct window w;
  const uint64_t scratch_load = DEV_SCRATCH + 32;
  const uint64_t scratch_store = DEV_SCRATCH + 24;

  prepare(DEV_COUNTER, (uint64_t)&store_word[1], 0x1111222233334444ul, 0);
  window_open(&w);
  enter_firmware(PAIR_STORE);
  window_close(&w);
  outcome("memory store", PAIR_STORE, NONE, 0, w.counter_before + 1, NONE);
  reads("memory store", &w, 1, offset_of(DEV_COUNTER), 1);
  if (store_word[1] != 0x1111222233334444ul) {
    FAIL("device_firmware_pair: memory store: memory %lx\n", store_word[1]);
  }

  prepare(DEV_COUNTER, scratch_store, 0x5555666677778888ul, 0);
  window_open(&w);
  enter_firmware(PAIR_STORE);
  window_close(&w);
  outcome("device store", PAIR_STORE, NONE, 0, w.counter_before + 1, NONE);
  reads("device store", &w, 1, offset_of(DEV_COUNTER), 1);
  if (dev_read(scratch_store) != 0x5555666677778888ul) {
    FAIL("device_firmware_pair: device store: scratch %lx\n", dev_read(scratch_store));
  }

  // Load and store of one device register: the load reads the old value
  dev_write(scratch_load, 0x0123456789abcdeful);
  prepare(scratch_load, scratch_load, 0x0fedcba987654321ul, 0);
  window_open(&w);
  enter_firmware(PAIR_STORE);
  window_close(&w);
  outcome("device store, same register", PAIR_STORE, NONE, 0, 0x0123456789abcdeful, NONE);
  reads("device store, same register", &w, 1, offset_of(scratch_load), 0);
  if (dev_read(scratch_load) != 0x0fedcba987654321ul) {
    FAIL("device_firmware_pair: device store, same register: scratch %lx\n", dev_read(scratch_load));
  }
}

int main(void)
{
  native_setup();
  csr_write(CSR_DBTUINTVEC, FIRMWARE_ENTRY);
  csr_write(CSR_DBTFWVEC, FIRMWARE_EXCEPTION);

  int before = failed;
  one_device();
  printf_lite("device_firmware_pair: one device a bundle, %d failed\n", failed - before);
  before = failed;
  drain();
  printf_lite("device_firmware_pair: LS1 behind a drain, %d failed\n", failed - before);
  before = failed;
  beside_store();
  printf_lite("device_firmware_pair: LS1 store, %d failed\n", failed - before);
  before = failed;
  interrupt_sweep();
  printf_lite("device_firmware_pair: interrupt sweep, %d failed\n", failed - before);

  native_off();
  printf_lite("device_firmware_pair: %d failed, %d lines used\n", failed, line_next);
  check(failed == 0, 2);
  return 0;
}
