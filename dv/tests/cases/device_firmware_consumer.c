// Firmware bundles whose own micro-ops read the result of their device load,
// or of the load beside it. The firmware is in device_firmware_consumer.nat.
#include "lib.h"
#include "native.h"

#define CSR_DBTUINTVEC 0x7c9
#define CSR_DBTFWVEC   0x7ca

#define FIRMWARE_EXCEPTION 0x80380000ul
#define CASE_ROUTINES      0x80380200ul
#define CASE_STRIDE        0x100ul
// Bundle under test of the routines that begin with the four setup bundles
#define TEST_BUNDLE        0x38ul

#define NONE (~0ul)
#define CAUSE_LOAD_ACCESS 5
#define ROUNDS 2
#define RECORD_WORDS 8
#define LOG_MASK ((1ul << 60) - 1)

// The runs answer reads of this register with SLVERR
#define DEVICE_ERROR (DEVICE_BASE + 0x1f8)

// Record words: r52 to r55, FP stores, and the store under test
enum { R_LOAD, R_BESIDE, R_CONSUMER, R_SPARE, R_FP_RESULT, R_FP_LOAD, R_STORED = 7 };

// Lines that the firmware's loads refill in round 0, 256 bytes apart. Word w
// of line n holds LINE_BASE + n * 256 + w until the guest changes the used
// words before round 1, which then hits.
#define LINES 4
#define LINE_BASE 0x6c69000000000000ul
#define LINE_ROUND 0x10000000ul
asm(
  "  .section .data.consumer_lines, \"aw\"\n"
  "  .balign 256\n"
  "  .globl consumer_lines\n"
  "consumer_lines:\n"
  "  .set line, 0\n"
  "  .rept " XSTR(LINES) "\n"
  "  .set word, 0\n"
  "  .rept 8\n"
  "  .dword " XSTR(LINE_BASE) " + line * 256 + word\n"
  "  .set word, word + 1\n"
  "  .endr\n"
  "  .zero 192\n"
  "  .set line, line + 1\n"
  "  .endr\n"
  "  .globl consumer_lines_last\n"
  "  .set consumer_lines_last, consumer_lines + " XSTR(LINES) " * 256 - 1\n"
  "  .globl consumer_order_ls1\n"
  "  .set consumer_order_ls1, consumer_lines + 256\n"
  "  .globl consumer_order_ls0\n"
  "  .set consumer_order_ls0, consumer_lines + 512\n"
  "  .balign 64\n"
  "  .globl consumer_error_lines\n"
  "consumer_error_lines:\n"
  "  .zero 128\n"
  "  .globl consumer_error_last\n"
  "  .set consumer_error_last, consumer_error_lines + 127\n"
  "  .text\n");
extern volatile uint64_t consumer_lines[LINES * 32];
extern volatile uint64_t consumer_error_lines[16];

// The software micro-interrupt is taken at the nop after the CSR write, with
// the device address in a1 for the routine that reads it in its first bundle
asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .globl enter_firmware\n"
  "enter_firmware:\n"
  "  csrw 0x7cc, a0\n"
  "  nop\n"
  "  nop\n"
  "  fence\n"
  "  ret\n"
  "  .option pop\n");
void enter_firmware(uint64_t routine, uint64_t device);

// Copy of the record area made by the firmware tail, then the firmware
// exception's cause, tval and PC
volatile uint64_t consumer_results[RECORD_WORDS + 3] __attribute__((aligned(64)));
static volatile uint64_t guest_traps;

enum {
  C_LS0_ALU, C_LS1_STORE, C_LS1_MISS, C_LS1_DEVICE, C_MEMORY, C_LS0_STORE, C_ALU_STORE, C_MD, C_FP_CONVERT,
  C_FP_LOAD, C_LS1_ERROR, C_LS0_ERROR, C_SLVERR, C_FIRST, CASES
};

static const char *const case_names[CASES] = {
  "device load in LS0 read by ALU0",
  "device load in LS0 as LS1 store data",
  "device load in LS0, ALU0 reads the missing LS1 load",
  "device load in LS1 behind a missing LS0 load, read by ALU0",
  "main memory in place of the device",
  "device load in LS1 as LS0 store data",
  "ALU0 result of the device load as LS1 store data",
  "device load read by MD",
  "device load read by an FP conversion",
  "FP device load read by an FP move",
  "refill error in LS1 beside a device load that ALU0 reads",
  "refill error in LS0 beside a device load in LS1 that ALU0 reads",
  "device load answered with SLVERR, read by ALU0",
  "device load and its reader in the first bundle",
};

// Device register of each case, zero for none
static const uint64_t device_offsets[CASES] = {
  0x140, 0x148, 0x150, 0x158, 0, 0x160, 0x168, 0x170, 0x178, 0x180, 0x188, 0x190, 0x1f8, 0x198,
};

struct expected {
  uint64_t device;
  uint64_t reads;
  uint64_t cause;
  uint64_t tval;
  uint64_t pc;
  uint64_t record[RECORD_WORDS];
};

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  guest_traps++;
  printf_lite("device_firmware_consumer: guest trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t routine(int number)
{
  return CASE_ROUTINES + CASE_STRIDE * (uint64_t)number;
}

static uint64_t device_value(int number, int round)
{
  return 0x5eed00000000ul + (uint64_t)number * 0x01010101ul + (uint64_t)round * 0x100000000ul;
}

static uint64_t line_value(int line, int word, int round)
{
  return LINE_BASE + (uint64_t)line * 256 + (uint64_t)word + (round ? LINE_ROUND : 0);
}

static uint64_t double_bits(uint64_t value)
{
  union {
    double number;
    uint64_t bits;
  } convert;
  convert.number = (double)value;
  return convert.bits;
}

static void expect_case(int number, int round, struct expected *e)
{
  uint64_t value = device_value(number, round);
  uint64_t *r = e->record;

  e->device = device_offsets[number] ? DEVICE_BASE + device_offsets[number] : 0;
  e->reads = device_offsets[number] ? 1 : 0;
  e->cause = NONE;
  e->tval = NONE;
  e->pc = NONE;
  for (int i = 0; i < RECORD_WORDS; i++) {
    r[i] = 0;
  }

  switch (number) {
  case C_LS0_ALU:
  case C_FIRST:
    r[R_LOAD] = value;
    r[R_CONSUMER] = value + 1;
    break;
  case C_LS1_STORE:
    r[R_LOAD] = value;
    r[R_STORED] = value;
    break;
  case C_LS1_MISS:
    r[R_LOAD] = value;
    r[R_BESIDE] = line_value(1, 0, round);
    r[R_CONSUMER] = r[R_BESIDE] + 1;
    break;
  case C_LS1_DEVICE:
    r[R_LOAD] = value;
    r[R_BESIDE] = line_value(2, 1, round);
    r[R_CONSUMER] = value + 1;
    break;
  case C_MEMORY:
    r[R_LOAD] = line_value(3, 1, round);
    r[R_CONSUMER] = r[R_LOAD] + 1;
    break;
  case C_LS0_STORE:
    r[R_LOAD] = value;
    r[R_CONSUMER] = value + 1;
    r[R_STORED] = value;
    break;
  case C_ALU_STORE:
    r[R_LOAD] = value;
    r[R_CONSUMER] = value + 1;
    r[R_STORED] = value + 1;
    break;
  case C_MD:
    r[R_LOAD] = value;
    r[R_CONSUMER] = value + 1;
    r[R_SPARE] = value * value;
    break;
  case C_FP_CONVERT:
    r[R_LOAD] = value;
    r[R_CONSUMER] = value + 1;
    r[R_FP_RESULT] = double_bits(value);
    break;
  case C_FP_LOAD:
    r[R_CONSUMER] = value;
    r[R_FP_LOAD] = value;
    break;
  default:
    break;
  }

  // The bundle is discarded before its device read counts, and the firmware tail never runs
  if (number == C_LS1_ERROR || number == C_LS0_ERROR || number == C_SLVERR) {
    e->reads = 0;
    e->cause = CAUSE_LOAD_ACCESS;
    e->pc = routine(number) + TEST_BUNDLE;
    e->tval = number == C_LS1_ERROR ? (uint64_t)&consumer_error_lines[1]
              : number == C_LS0_ERROR ? (uint64_t)&consumer_error_lines[10]
              : DEVICE_ERROR;
    for (int i = 0; i < RECORD_WORDS; i++) {
      r[i] = NONE;
    }
  }
}

static int run(int number, int round)
{
  struct expected e;
  expect_case(number, round, &e);

  for (int i = 0; i < RECORD_WORDS + 3; i++) {
    consumer_results[i] = NONE;
  }
  if (e.device && number != C_SLVERR) {
    dev_write(e.device, device_value(number, round));
  }
  csr_write(CSR_DBTUINTVEC, routine(number));
  asm volatile ("fence" ::: "memory");

  uint64_t count_before = dev_read(DEV_READ_COUNT);
  uint64_t log_before = dev_read(DEV_READ_LOG);
  enter_firmware(routine(number), e.device);
  uint64_t reads = dev_read(DEV_READ_COUNT) - count_before;
  uint64_t log = dev_read(DEV_READ_LOG);

  uint64_t log_expected = e.reads ? ((log_before << 12) | (e.device & 0xfff)) & LOG_MASK : log_before;
  uint64_t cause = consumer_results[RECORD_WORDS];
  uint64_t tval = consumer_results[RECORD_WORDS + 1];
  uint64_t pc = consumer_results[RECORD_WORDS + 2];
  int good = reads == e.reads && log == log_expected && cause == e.cause && tval == e.tval && pc == e.pc;
  for (int i = 0; i < RECORD_WORDS; i++) {
    good = good && consumer_results[i] == e.record[i];
  }
  if (good) {
    return 1;
  }

  printf_lite("device_firmware_consumer: round %d, %s: %lu device reads, log %lx, cause %lx tval %lx pc %lx; "
              "expected %lu, log %lx, cause %lx tval %lx pc %lx\n", round, case_names[number], reads, log,
              cause, tval, pc, e.reads, log_expected, e.cause, e.tval, e.pc);
  for (int i = 0; i < RECORD_WORDS; i++) {
    if (consumer_results[i] != e.record[i]) {
      printf_lite("device_firmware_consumer: round %d, %s: record word %d is %lx, expected %lx\n", round,
                  case_names[number], i, consumer_results[i], e.record[i]);
    }
  }
  return 0;
}

// New values in the words that the cases load, which also brings their lines in
static void change_lines(void)
{
  consumer_lines[1 * 32 + 0] = line_value(1, 0, 1);
  consumer_lines[2 * 32 + 1] = line_value(2, 1, 1);
  consumer_lines[3 * 32 + 1] = line_value(3, 1, 1);
  asm volatile ("fence" ::: "memory");
}

int main(void)
{
  int failed = 0;

  native_setup();
  csr_write(CSR_DBTFWVEC, FIRMWARE_EXCEPTION);

  for (int round = 0; round < ROUNDS; round++) {
    if (round == 1) {
      change_lines();
    }
    for (int number = 0; number < CASES; number++) {
      printf_lite("device_firmware_consumer: round %d, %s\n", round, case_names[number]);
      failed += !run(number, round);
    }
  }
  native_off();

  printf_lite("device_firmware_consumer: %d cases in each of %d rounds, %d failed, %lu guest traps\n", CASES,
              ROUNDS, failed, guest_traps);
  check(failed == 0 && guest_traps == 0, 2);
  return 0;
}
