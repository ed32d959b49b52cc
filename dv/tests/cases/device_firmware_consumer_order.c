// Firmware bundles whose own micro-ops read the result of their device load,
// against the device row of the interface specification, section "Memory
// ordering". The firmware is in device_firmware_consumer_order.nat.
#include "lib.h"
#include "lod_csr.h"
#include "native.h"

#define FIRMWARE_ENTRY     0x80380000ul
#define FIRMWARE_EXCEPTION 0x80380200ul
#define DRAIN_ALU          0x80380400ul
#define DRAIN_STORE        0x80380500ul
#define DRAIN_MD           0x80380600ul
#define DRAIN_FP           0x80380700ul
#define LS1_PARTNER        0x80380800ul
#define BOTH_CONSUMERS     0x80380900ul
#define LS0_PARTNER        0x80380a00ul
#define YOUNGER_MISS       0x80380b00ul

#define NONE (~0ul)
#define TC_BYTES 0x100000ul
#define CAUSE_INTERRUPT (1ul << 63)
#define MIE_MTIE (1ul << 7)
#define MIE_MEIE (1ul << 11)
#define CAUSE_MISALIGNED_LOAD 4
#define CAUSE_LOAD_ACCESS 5

// Above the 40-bit physical address space
#define OUTSIDE_MEMORY 0x10000000000ul

#define LINES 320
#define ERROR_LINES 8
#define PATTERN_BASE 0x2468000000000000ul
#define PATTERN_STEP 0x10003ul
#define REPORTS 24

// Device words of the cases: the consumer bundle's own store, and the older
// bundle's device store
#define OWN_STORE   (DEV_SCRATCH + 0x40)
#define OLDER_STORE (DEV_SCRATCH + 0x48)
#define LOG_WRITE   0x8000ul

#define OFFSETS 48
#define MIN_DURING 4
#define XLATE_CALLS 6

enum { A_DEVICE, A_PARTNER, A_LINE_A, A_LINE_B, A_OLDER_DEVICE, A_OWN_STORE, A_VALUE, A_YOUNGER, A_WORDS };
enum { R_ROUTINE, R_DEVICE, R_PARTNER, R_SUM, R_FP, R_MIXED, R_YOUNGER, R_YOUNGER_SUM, R_MIP_ENTRY,
       R_MIP_AFTER, R_MIP_END, R_RESUME, R_CAUSE, R_TVAL, R_PC, R_WORDS };
enum { KIND_MEI, KIND_MTI, KINDS };

// Lines that the firmware loads or stores to before any other access, and
// lines that the bus answers with SLVERR
asm(
  "  .section .data.order_lines, \"aw\"\n"
  "  .balign 64\n"
  "  .globl order_lines\n"
  "order_lines:\n"
  "  .set pattern, " XSTR(PATTERN_BASE) "\n"
  "  .rept " XSTR(LINES) " * 8\n"
  "  .quad pattern\n"
  "  .set pattern, pattern + " XSTR(PATTERN_STEP) "\n"
  "  .endr\n"
  "  .balign 64\n"
  "  .globl order_error_lines\n"
  "order_error_lines:\n"
  "  .zero " XSTR(ERROR_LINES) " * 64\n"
  "  .globl order_error_last\n"
  "  .set order_error_last, order_error_lines + " XSTR(ERROR_LINES) " * 64 - 1\n"
  "  .text\n");
extern volatile uint64_t order_lines[LINES * 8];
extern volatile uint64_t order_error_lines[ERROR_LINES * 8];

// Guest functions with a translation each (one with a guest-class, one with
// a native-class device load)
asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 64\n"
  "  .globl order_xlate_guest\n"
  "order_xlate_guest:\n"
  "  ld t1, 0(a0)\n"
  "  addi a0, t1, 1\n"
  "  ret\n"
  "  .balign 64\n"
  "  .globl order_xlate_native\n"
  "order_xlate_native:\n"
  "  ld t1, 0(a0)\n"
  "  addi a0, t1, 1\n"
  "  ret\n"
  "  .option pop\n");
uint64_t order_xlate_guest(uint64_t address);
uint64_t order_xlate_native(uint64_t address);

// The software micro-interrupt is taken at the next commit point after the
// CSR write, so fwresumepc lies between enter_resume_low and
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

volatile uint64_t order_args[A_WORDS] __attribute__((aligned(64)));
volatile uint64_t order_results[16] __attribute__((aligned(64)));

static volatile uint64_t taken[KINDS];
static volatile uint64_t last_epc[KINDS];
static volatile uint64_t traps_in_range;
static int failed;
static int line_next;
static const char *group = "";

static const uint64_t mip_bits[KINDS] = {MIE_MEIE, MIE_MTIE};
static const char kind_names[KINDS][4] = {"MEI", "MTI"};

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  int kind = cause == (CAUSE_INTERRUPT | 11) ? KIND_MEI : cause == (CAUSE_INTERRUPT | 7) ? KIND_MTI : -1;
  if (kind < 0) {
    printf_lite("device_firmware_consumer_order: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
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

static int report(void)
{
  return failed++ < REPORTS;
}

#define FAIL(...) do { if (report()) { printf_lite(__VA_ARGS__); } } while (0)

static uint64_t fresh_line(void)
{
  if (line_next >= LINES) {
    printf_lite("device_firmware_consumer_order: out of lines\n");
    exit(92);
  }
  return (uint64_t)line_next++;
}

static uint64_t word_address(uint64_t line, int word)
{
  return (uint64_t)&order_lines[line * 8 + (uint64_t)word];
}

static uint64_t word_value(uint64_t line, int word)
{
  return PATTERN_BASE + (line * 8 + (uint64_t)word) * PATTERN_STEP;
}

static uint64_t fp_bits(uint64_t value)
{
  union {
    double d;
    uint64_t bits;
  } convert;
  convert.d = (double)(int64_t)value;
  return convert.bits;
}

// Device reads and the access log around one firmware run. The counter and
// the read count are read before, the read count and the log after.
struct window {
  uint64_t counter;
  uint64_t reads;
  uint64_t log;
};

static void window_open(struct window *w)
{
  w->counter = dev_read(DEV_COUNTER);
  w->reads = dev_read(DEV_READ_COUNT);
}

static void window_close(struct window *w)
{
  uint64_t reads = dev_read(DEV_READ_COUNT);
  w->log = dev_read(DEV_ACCESS_LOG);
  w->reads = reads - w->reads;
}

static uint64_t log_entry(uint64_t log, int age)
{
  return (log >> (16 * age)) & 0xffff;
}

static void prepare(uint64_t device, uint64_t partner, uint64_t line_a, uint64_t line_b, uint64_t own_store,
                    uint64_t value, uint64_t younger)
{
  for (int i = 0; i < R_WORDS; i++) {
    order_results[i] = NONE;
  }
  order_args[A_DEVICE] = device;
  order_args[A_PARTNER] = partner;
  order_args[A_LINE_A] = line_a;
  order_args[A_LINE_B] = line_b;
  order_args[A_OLDER_DEVICE] = OLDER_STORE;
  order_args[A_OWN_STORE] = own_store;
  order_args[A_VALUE] = value;
  order_args[A_YOUNGER] = younger;
  asm volatile ("fence" ::: "memory");
}

// One result word against its expected value
static void expect(const char *name, int round, const char *what, uint64_t seen, uint64_t wanted)
{
  if (seen != wanted) {
    FAIL("device_firmware_consumer_order: %s: %s, round %d: %s %lx, expected %lx\n", group, name, round, what,
         seen, wanted);
  }
}

// A retired bundle (cause NONE) or a firmware exception at the consumer bundle
static void expect_end(const char *name, int round, uint64_t routine, uint64_t cause, uint64_t tval)
{
  expect(name, round, "routine", order_results[R_ROUTINE], routine);
  expect(name, round, "fwexccause", order_results[R_CAUSE], cause);
  if (cause != NONE) {
    expect(name, round, "fwexctval", order_results[R_TVAL], tval);
    expect(name, round, "fwexcpc", order_results[R_PC], routine);
  }
}

static void expect_reads(const char *name, int round, const struct window *w, uint64_t reads)
{
  expect(name, round, "device reads", w->reads, reads);
  expect(name, round, "counter", dev_read(DEV_COUNTER), w->counter + 1 + reads);
}

static int resumed_in_enter(void)
{
  uint64_t resume = order_results[R_RESUME];
  return resume >= (uint64_t)enter_resume_low && resume <= (uint64_t)enter_resume_high;
}

// A translation whose region bundle holds a device load and its consumer
// rolls back before any read, and the guest code reads the device once. The
// rollbacks themselves are checked in the commit log.
static void translation(void)
{
  struct window w;
  group = "translation";
  for (int call = 0; call < 2 * XLATE_CALLS; call++) {
    int native_class = call >= XLATE_CALLS;
    const char *name = native_class ? "native-class load" : "guest-class load";
    window_open(&w);
    uint64_t value = native_class ? order_xlate_native(DEV_COUNTER) : order_xlate_guest(DEV_COUNTER);
    window_close(&w);
    expect(name, call, "result", value, w.counter + 2);
    expect_reads(name, call, &w, 1);
  }
}

// Older stores drain before the consumer bundle's device read: two native
// stores to lines that miss, a third store and a device store, in the two
// bundles before it. The consumer's device load reads the open refills at the
// bus, the access log or the counter, and the consumer's own device store
// comes after the read.
static const uint64_t drain_routines[4] = {DRAIN_ALU, DRAIN_STORE, DRAIN_MD, DRAIN_FP};
static const char *drain_names[4] = {"ALU operand", "store data", "multiply operand", "FP operand"};

static void drain_round(int kind, uint64_t device, int older, int round)
{
  const char *name = drain_names[kind];
  uint64_t routine = drain_routines[kind];
  int word = round % 7;
  uint64_t line_a = older ? fresh_line() : 0;
  uint64_t line_b = older ? fresh_line() : 0;
  uint64_t value = 0x7100000000000000ul + 0x100ul * (uint64_t)round;
  struct window w;

  dev_write(OWN_STORE, NONE);
  dev_write(OLDER_STORE, NONE);
  prepare(device, 0, older ? word_address(line_a, word) : 0, older ? word_address(line_b, word) : 0,
          OWN_STORE, value, 0);
  window_open(&w);
  enter_firmware(routine);
  window_close(&w);

  expect_end(name, round, routine, NONE, 0);
  uint64_t loaded = order_results[R_DEVICE];
  if (device == DEV_OPEN_REFILLS) {
    expect(name, round, "open refills at the device read", loaded, 0);
  } else if (device == DEV_ACCESS_LOG) {
    expect(name, round, "newest access before the device read", log_entry(loaded, 0),
           LOG_WRITE | (OLDER_STORE & 0xfff));
  } else {
    expect(name, round, "counter", loaded, w.counter + 1);
  }
  uint64_t own = dev_read(OWN_STORE);
  switch (kind) {
  case 0:
    expect(name, round, "sum", order_results[R_SUM], loaded + 1);
    expect(name, round, "own device store", own, loaded + 1);
    break;
  case 1:
    expect(name, round, "own device store", own, loaded);
    break;
  case 2:
    expect(name, round, "product", order_results[R_SUM], loaded * 3);
    expect(name, round, "own device store", own, value + 3);
    break;
  default:
    expect(name, round, "FP conversion", order_results[R_FP], fp_bits(loaded));
    expect(name, round, "own device store", own, value + 3);
    break;
  }

  // Newest first: the own store, the read, the older device store
  expect(name, round, "access log, newest", log_entry(w.log, 0), LOG_WRITE | (OWN_STORE & 0xfff));
  expect(name, round, "access log, the read", log_entry(w.log, 1), device & 0xfff);
  if (older) {
    expect(name, round, "access log, before the read", log_entry(w.log, 2), LOG_WRITE | (OLDER_STORE & 0xfff));
    expect(name, round, "older device store", dev_read(OLDER_STORE), value + 4);
    expect(name, round, "first line", order_lines[line_a * 8 + (uint64_t)word], value + 1);
    expect(name, round, "second line", order_lines[line_b * 8 + (uint64_t)word], value + 2);
    expect(name, round, "first line, next word", order_lines[line_a * 8 + (uint64_t)word + 1], value + 3);
  }
  uint64_t counter_reads = device == DEV_COUNTER;
  expect(name, round, "device reads", w.reads, 1);
  expect(name, round, "counter", dev_read(DEV_COUNTER), w.counter + 1 + counter_reads);
}

static void drain(void)
{
  static const uint64_t registers[3] = {DEV_OPEN_REFILLS, DEV_ACCESS_LOG, DEV_COUNTER};
  int round = 0;
  group = "older stores";
  for (int kind = 0; kind < 4; kind++) {
    for (int i = 0; i < 3; i++) {
      drain_round(kind, registers[i], 1, round++);
    }
    drain_round(kind, DEV_COUNTER, 0, round++);
  }
}

// A device load whose bundle another access discards: no read, and the
// firmware exception names that access
struct fault_case {
  const char *name;
  uint64_t routine;
  uint64_t partner;
  uint64_t cause;
};

static void faults(void)
{
  struct window w;
  group = "other access faults";
  for (int round = 0; round < 3; round++) {
    uint64_t line = fresh_line();
    uint64_t misaligned = word_address(line, round) + 1 + (uint64_t)round * 2;
    uint64_t outside = OUTSIDE_MEMORY + 8 * (uint64_t)round;
    uint64_t error = (uint64_t)&order_error_lines[round * 8 + round];
    const struct fault_case cases[] = {
      {"misaligned LS1, ALU reads LS0", LS1_PARTNER, misaligned, CAUSE_MISALIGNED_LOAD},
      {"misaligned LS1, ALUs read both", BOTH_CONSUMERS, misaligned, CAUSE_MISALIGNED_LOAD},
      {"LS1 outside memory, ALU reads LS0", LS1_PARTNER, outside, CAUSE_LOAD_ACCESS},
      {"LS1 outside memory, ALUs read both", BOTH_CONSUMERS, outside, CAUSE_LOAD_ACCESS},
      {"LS1 refill error, ALU reads LS0", LS1_PARTNER, error, CAUSE_LOAD_ACCESS},
      {"LS1 refill error, ALUs read both", BOTH_CONSUMERS, error, CAUSE_LOAD_ACCESS},
      {"misaligned LS0, device load in LS1", LS0_PARTNER, misaligned, CAUSE_MISALIGNED_LOAD},
      {"LS0 outside memory, device load in LS1", LS0_PARTNER, outside, CAUSE_LOAD_ACCESS},
      {"LS0 refill error, device load in LS1", LS0_PARTNER, error, CAUSE_LOAD_ACCESS},
    };
    for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
      const struct fault_case *c = &cases[i];
      prepare(DEV_COUNTER, c->partner, 0, 0, 0, 0, 0);
      window_open(&w);
      enter_firmware(c->routine);
      window_close(&w);
      expect_end(c->name, round, c->routine, c->cause, c->partner);
      expect(c->name, round, "device load", order_results[R_DEVICE], NONE);
      expect(c->name, round, "other load", order_results[R_PARTNER], NONE);
      expect(c->name, round, "consumer", order_results[R_SUM], NONE);
      expect_reads(c->name, round, &w, 0);
    }
  }
}

// A device load beside a load that misses or hits, in either pipe, read by
// ALU operands. With the open refills as the device register, the read must
// come after the other load's refill has returned.
static void partner_round(const char *name, uint64_t routine, uint64_t device, int cached, int round)
{
  struct window w;
  uint64_t line = fresh_line();
  int word = round % 8;
  uint64_t partner = word_value(line, word);
  if (cached) {
    (void)order_lines[line * 8 + (uint64_t)word];
  }
  prepare(device, word_address(line, word), 0, 0, 0, 0, 0);
  window_open(&w);
  enter_firmware(routine);
  window_close(&w);

  uint64_t loaded = device == DEV_COUNTER ? w.counter + 1 : 0;
  expect_end(name, round, routine, NONE, 0);
  expect(name, round, "device load", order_results[R_DEVICE], loaded);
  expect(name, round, "other load", order_results[R_PARTNER], partner);
  if (routine == BOTH_CONSUMERS) {
    expect(name, round, "other load plus one", order_results[R_SUM], partner + 1);
  } else {
    expect(name, round, "device load plus one", order_results[R_SUM], loaded + 1);
  }
  if (routine != LS1_PARTNER) {
    expect(name, round, "sum of both", order_results[R_MIXED], loaded + partner);
  }
  expect(name, round, "device reads", w.reads, 1);
  expect(name, round, "counter", dev_read(DEV_COUNTER), w.counter + 1 + (device == DEV_COUNTER));
}

static void partners(void)
{
  static const uint64_t registers[2] = {DEV_COUNTER, DEV_OPEN_REFILLS};
  int round = 0;
  group = "other load";
  for (int i = 0; i < 2; i++) {
    for (int cached = 0; cached < 2; cached++) {
      partner_round("LS1 load, ALU reads LS0", LS1_PARTNER, registers[i], cached, round++);
      partner_round("LS1 load, ALUs read both", BOTH_CONSUMERS, registers[i], cached, round++);
    }
  }
  for (int i = 0; i < 2; i++) {
    for (int cached = 0; cached < 2; cached++) {
      partner_round("LS0 load, ALUs read both", LS0_PARTNER, registers[i], cached, round++);
    }
  }
}

// MEI or MTI rises at swept offsets from the arming write while the consumer
// bundle holds. Guest interrupts stay pending in firmware context, so the
// bundle ends as it would alone, the counter is read once, and the interrupt
// is taken after the micro-interrupt return, at fwresumepc when it was
// pending there. The sweep spans one and a half times the firmware's own run.
enum { HOLD_LS1_MISS, HOLD_DEVICE, HOLD_LS0_MISS, HOLDS };
static const uint64_t hold_routines[HOLDS] = {BOTH_CONSUMERS, DRAIN_ALU, LS0_PARTNER};
static const char *hold_names[HOLDS] = {"LS1 refill", "device alone", "LS0 refill"};
static uint64_t before_firmware[HOLDS][KINDS];
static uint64_t before_bundle[HOLDS][KINDS];
static uint64_t during_bundle[HOLDS][KINDS];
static uint64_t after_bundle[HOLDS][KINDS];
static uint64_t pending_at_return[KINDS];

static void arm(int kind, uint64_t offset)
{
  if (kind == KIND_MEI) {
    dev_write(DEV_DELAY, offset);
    dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
  } else {
    csr_write(CSR_MTIMECMP, csr_read(time) + offset);
  }
}

static int wait_for(int kind, uint64_t target)
{
  for (int spin = 0; spin < 5000; spin++) {
    if (taken[kind] >= target) {
      return 1;
    }
  }
  return 0;
}

// One run of a hold case; returns its length in cycles
static uint64_t hold_round(int hold, int kind, uint64_t offset, int armed)
{
  const char *name = hold_names[hold];
  uint64_t routine = hold_routines[hold];
  uint64_t line = hold == HOLD_DEVICE ? 0 : fresh_line();
  int word = (int)(offset % 8);
  uint64_t partner = hold == HOLD_DEVICE ? NONE : word_value(line, word);
  uint64_t target = taken[kind] + 1;
  struct window w;

  dev_write(OWN_STORE, 0);
  prepare(DEV_COUNTER, hold == HOLD_DEVICE ? 0 : word_address(line, word), 0, 0, OWN_STORE, 0, 0);
  window_open(&w);
  if (armed) {
    arm(kind, offset);
  }
  uint64_t start = dev_read(DEV_CYCLE);
  enter_firmware(routine);
  uint64_t end = dev_read(DEV_CYCLE);
  uint64_t after = dev_read(DEV_COUNTER);
  int arrived = armed ? wait_for(kind, target) : 1;

  int round = (int)offset;
  expect_end(name, round, routine, NONE, 0);
  expect(name, round, "device load", order_results[R_DEVICE], w.counter + 1);
  expect(name, round, "other load", order_results[R_PARTNER], partner);
  if (hold == HOLD_LS1_MISS) {
    expect(name, round, "other load plus one", order_results[R_SUM], partner + 1);
  } else {
    expect(name, round, "device load plus one", order_results[R_SUM], w.counter + 2);
  }
  if (hold != HOLD_DEVICE) {
    expect(name, round, "sum of both", order_results[R_MIXED], w.counter + 1 + partner);
  }
  expect(name, round, "counter after the firmware", after, w.counter + 2);
  if (!armed) {
    return end - start;
  }

  uint64_t bit = mip_bits[kind];
  if (!arrived || taken[kind] != target) {
    FAIL("device_firmware_consumer_order: %s %s offset %lu: %lu interrupts taken, expected 1\n", name,
         kind_names[kind], offset, taken[kind] - (target - 1));
  } else if (resumed_in_enter() && (order_results[R_MIP_END] & bit)) {
    pending_at_return[kind]++;
    if (last_epc[kind] != order_results[R_RESUME]) {
      FAIL("device_firmware_consumer_order: %s %s offset %lu: interrupt pending at the return taken at %lx, "
           "fwresumepc %lx\n", name, kind_names[kind], offset, last_epc[kind], order_results[R_RESUME]);
    }
  }
  if (!resumed_in_enter()) {
    before_firmware[hold][kind]++;
  } else if (order_results[R_MIP_ENTRY] & bit) {
    before_bundle[hold][kind]++;
  } else if (order_results[R_MIP_AFTER] & bit) {
    during_bundle[hold][kind]++;
  } else {
    after_bundle[hold][kind]++;
  }
  return end - start;
}

static void interrupts(void)
{
  group = "interrupts";
  csr_write(CSR_MTIMECMP, ~0ul);
  csr_write(mie, MIE_MTIE | MIE_MEIE);
  csr_set(mstatus, MSTATUS_MIE);

  for (int hold = 0; hold < HOLDS; hold++) {
    // One run without an interrupt caches the routine and sets the span
    uint64_t span = hold_round(hold, KIND_MEI, 0, 0);
    uint64_t step = (span + span / 2) / OFFSETS;
    if (step == 0) {
      step = 1;
    }
    for (int kind = 0; kind < KINDS; kind++) {
      for (uint64_t i = 0; i < OFFSETS; i++) {
        hold_round(hold, kind, i * step, 1);
      }
      printf_lite("device_firmware_consumer_order: %s, %s every %lu cycles: interrupt before the firmware %lu, "
                  "before the bundle %lu, during it %lu, after it %lu\n", hold_names[hold], kind_names[kind], step,
                  before_firmware[hold][kind], before_bundle[hold][kind], during_bundle[hold][kind],
                  after_bundle[hold][kind]);
      // A refill wait must be met by the sweep from before to after
      uint64_t before = before_firmware[hold][kind] + before_bundle[hold][kind];
      if (hold != HOLD_DEVICE && (during_bundle[hold][kind] < MIN_DURING || before == 0
                                  || after_bundle[hold][kind] == 0)) {
        FAIL("device_firmware_consumer_order: %s %s: the sweep does not span the wait\n", hold_names[hold],
             kind_names[kind]);
      }
    }
  }
  csr_clear(mstatus, MSTATUS_MIE);
  csr_write(mie, 0);

  for (int kind = 0; kind < KINDS; kind++) {
    printf_lite("device_firmware_consumer_order: %s pending at the micro-interrupt return in %lu rounds\n",
                kind_names[kind], pending_at_return[kind]);
    if (pending_at_return[kind] == 0) {
      FAIL("device_firmware_consumer_order: %s: no interrupt pending at the return\n", kind_names[kind]);
    }
  }
  if (traps_in_range != 0) {
    FAIL("device_firmware_consumer_order: %lu interrupts taken in firmware context\n", traps_in_range);
  }
}

// Runahead on, the miss timer swept: a missing LS1 load beside the device
// load, a missing LS0 load beside a device load in LS1, and a younger bundle
// whose load misses while the consumer's device read is out. The device is
// read once in each. A guest-mode miss first shows that the setting starts
// episodes at all.
static void runahead(void)
{
  static const uint64_t timers[4] = {2, 12, 40, 120};
  int round = 0;
  group = "runahead";

  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 12);
  uint64_t guest_entries = dev_read(DEV_RUNAHEAD_COUNT);
  uint64_t line = fresh_line();
  uint64_t loaded;
  asm volatile ("ld %0, 0(%1)\n  addi %0, %0, 1\n" : "=&r"(loaded) : "r"(word_address(line, 0)) : "memory");
  expect("guest miss", 0, "value", loaded, word_value(line, 0) + 1);
  guest_entries = dev_read(DEV_RUNAHEAD_COUNT) - guest_entries;
  if (guest_entries == 0) {
    FAIL("device_firmware_consumer_order: runahead: no episode on a guest miss\n");
  }

  uint64_t entries = dev_read(DEV_RUNAHEAD_COUNT);
  for (int t = 0; t < 4; t++) {
    lod_csr_write(LOD_CSR_DBTMISSTIMER, timers[t]);
    for (int repeat = 0; repeat < 2; repeat++) {
      partner_round("LS1 miss, ALUs read both", BOTH_CONSUMERS, DEV_COUNTER, 0, round++);
      partner_round("LS0 miss, ALUs read both", LS0_PARTNER, DEV_COUNTER, 0, round++);

      struct window w;
      uint64_t younger = fresh_line();
      int word = round % 8;
      prepare(DEV_COUNTER, 0, 0, 0, 0, 0, word_address(younger, word));
      window_open(&w);
      enter_firmware(YOUNGER_MISS);
      window_close(&w);
      const char *name = "younger miss";
      expect_end(name, round, YOUNGER_MISS, NONE, 0);
      expect(name, round, "device load", order_results[R_DEVICE], w.counter + 1);
      expect(name, round, "device load plus one", order_results[R_SUM], w.counter + 2);
      expect(name, round, "younger load", order_results[R_YOUNGER], word_value(younger, word));
      expect(name, round, "younger load plus one", order_results[R_YOUNGER_SUM], word_value(younger, word) + 1);
      expect_reads(name, round, &w, 1);
      round++;
    }
  }
  entries = dev_read(DEV_RUNAHEAD_COUNT) - entries;
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  printf_lite("device_firmware_consumer_order: runahead episodes: %lu on the guest miss, %lu in %d firmware "
              "rounds\n", guest_entries, entries, round);
}

int main(void)
{
  native_setup();
  csr_write(LOD_CSR_DBTUINTVEC, FIRMWARE_ENTRY);
  csr_write(LOD_CSR_DBTFWVEC, FIRMWARE_EXCEPTION);

  void (*const groups[])(void) = {translation, faults, drain, partners, interrupts, runahead};
  for (unsigned i = 0; i < sizeof groups / sizeof groups[0]; i++) {
    int before = failed;
    groups[i]();
    printf_lite("device_firmware_consumer_order: %s, %d failed\n", group, failed - before);
  }

  native_off();
  printf_lite("device_firmware_consumer_order: %d failed, %d lines used\n", failed, line_next);
  check(failed == 0, 2);
  return 0;
}
