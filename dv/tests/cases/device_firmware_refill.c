// Device counter loads beside a second load in one firmware bundle, whose refill fails, succeeds or is not needed
#include "lib.h"
#include "native.h"

#define CSR_DBTUINTVEC 0x7c9
#define CSR_DBTFWVEC   0x7ca
#define CSR_DBTSWUINT  0x7cc

// Routines of device_firmware_refill.nat and the offset of their load bundle
#define REFILL_ERROR       0x80380000ul
#define DEVICE_LS0         0x80380100ul
#define DEVICE_LS1         0x80380200ul
#define DEVICE_LS0_DRAIN   0x80380300ul
#define FIRMWARE_EXCEPTION 0x80380400ul
#define REFILL_ERROR_LOADS     (REFILL_ERROR + 32)
#define DEVICE_LS0_LOADS       (DEVICE_LS0 + 28)
#define DEVICE_LS1_LOADS       (DEVICE_LS1 + 28)
#define DEVICE_LS0_DRAIN_LOADS (DEVICE_LS0_DRAIN + 80)

// The run's SLVERR window is 0x8010_3000 to 0x8010_3FFF. refill_error reads
// its first line, and two other error cases use 8 lines above it, each first
// refilled in rounds 0 to 3 and again from round 4 on, so both memory
// latencies of the run reach the error. The drain case takes a new line from
// line 16 on in every round, so its error always comes at the latency of the
// drain's own refill.
#define ERROR_LINE   0x80103000ul
// The program ends below FREE_MEMORY, and each drain store takes a line of its own above it
#define FREE_MEMORY  0x80100000ul
#define DRAIN_LINES  0x80110000ul

#define ROUNDS 16
#define CASES 11
#define UNTOUCHED (~0ul)

enum { RECORD_DEVICE, RECORD_MEMORY, RECORD_CAUSE, RECORD_TVAL, RECORD_PC, RECORD_DRAIN = 6, RECORD_WAIT };

// Three lines a round that no guest access touches, so the firmware load
// refills them, then one line a round that the guest loads first. Word w of
// line n holds 0x5a5a_0000_0000_0000 + n * 256 + w.
#define DATA_LINES (4 * ROUNDS)
asm(
  "  .section .data.device_lines, \"aw\"\n"
  "  .balign 64\n"
  "  .globl data_lines\n"
  "data_lines:\n"
  "  .set data_line, 0\n"
  "  .rept " XSTR(DATA_LINES) "\n"
  "  .set data_word, 0\n"
  "  .rept 8\n"
  "  .dword 0x5a5a000000000000 + data_line * 256 + data_word\n"
  "  .set data_word, data_word + 1\n"
  "  .endr\n"
  "  .set data_line, data_line + 1\n"
  "  .endr\n"
  "  .text\n");
extern volatile uint64_t data_lines[DATA_LINES][8];
extern char _end[];

volatile uint64_t firmware_records[8] __attribute__((aligned(64)));
static volatile uint64_t guest_traps;

struct device_case {
  const char *name;
  uint64_t routine;
  uint64_t loads;
  uint64_t address;
  uint64_t drain;
  uint64_t wait;
  int cached;
  uint64_t cause;
  uint64_t tval;
  uint64_t reads;
  uint64_t memory;
};

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  guest_traps++;
  printf_lite("device_firmware_refill: guest trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t data_value(int line, int word)
{
  return 0x5a5a000000000000ul + (uint64_t)line * 256 + (uint64_t)word;
}

static uint64_t error_address(int round, int use)
{
  uint64_t line = use < 2 ? 1 + (uint64_t)((round % 4) * 2 + use) : 16 + (uint64_t)round;
  return ERROR_LINE + 64 * line + 8 * (uint64_t)(round % 8);
}

static int run(const struct device_case *c, int round, int report)
{
  for (int i = RECORD_DEVICE; i <= RECORD_PC; i++) {
    firmware_records[i] = UNTOUCHED;
  }
  firmware_records[RECORD_DRAIN] = c->drain;
  firmware_records[RECORD_WAIT] = c->wait;
  csr_write(CSR_DBTUINTVEC, c->routine);
  if (c->cached) {
    (void)*(volatile uint64_t *)c->address;
  }
  asm volatile ("fence" ::: "memory");

  // Enter the firmware between two counter reads
  uint64_t before = dev_read(DEV_COUNTER);
  csr_write(CSR_DBTSWUINT, c->address);
  asm volatile ("nop\n nop\n fence" ::: "memory");
  uint64_t after = dev_read(DEV_COUNTER);

  uint64_t reads = after - before - 1;
  uint64_t device = firmware_records[RECORD_DEVICE];
  uint64_t memory = firmware_records[RECORD_MEMORY];
  uint64_t cause = firmware_records[RECORD_CAUSE];
  uint64_t tval = firmware_records[RECORD_TVAL];
  uint64_t pc = firmware_records[RECORD_PC];
  int good = reads == c->reads;
  if (c->cause) {
    good = good && cause == c->cause && tval == c->tval && pc == c->loads
           && device == UNTOUCHED && memory == UNTOUCHED;
  } else {
    good = good && cause == UNTOUCHED && tval == UNTOUCHED && pc == UNTOUCHED
           && device == before + 1 && memory == c->memory;
  }
  if (!good && report) {
    printf_lite("device_firmware_refill: %s, round %d, address %lx: expected %lu device reads, "
                "cause %lu tval %lx pc %lx; seen %lu device reads, cause %lx tval %lx pc %lx, "
                "device %lx (counter before %lx), memory %lx (expected %lx)\n",
                c->name, round, c->address, c->reads, c->cause, c->tval, c->loads, reads, cause, tval,
                pc, device, before, memory, c->memory);
  }
  return good;
}

static void round_cases(int round, struct device_case *cases)
{
  int fresh = 3 * round;
  int cached = 3 * ROUNDS + round;
  int word = round % 8;
  uint64_t wait = (uint64_t)round;
  uint64_t fresh_ls1 = (uint64_t)&data_lines[fresh][word];
  uint64_t fresh_ls0 = (uint64_t)&data_lines[fresh + 1][word];
  uint64_t fresh_drain = (uint64_t)&data_lines[fresh + 2][word];
  uint64_t cached_ls1 = (uint64_t)&data_lines[cached][word];
  uint64_t misaligned = (uint64_t)&data_lines[cached][0] + 1 + round % 7;
  uint64_t drain_error = DRAIN_LINES + 128 * (uint64_t)round;
  uint64_t drain_refill = drain_error + 64;
  const struct device_case table[CASES] = {
    {"refill error in LS1", REFILL_ERROR, REFILL_ERROR_LOADS, 0, 0, 0, 0, 5, ERROR_LINE, 0, 0},
    {"refill error in LS1 at the guest's address", DEVICE_LS0, DEVICE_LS0_LOADS, error_address(round, 0),
     0, 0, 0, 5, error_address(round, 0), 0, 0},
    {"refill error in LS0, device load in LS1", DEVICE_LS1, DEVICE_LS1_LOADS, error_address(round, 1),
     0, 0, 0, 5, error_address(round, 1), 0, 0},
    {"misaligned load in LS1", DEVICE_LS0, DEVICE_LS0_LOADS, misaligned, 0, 0, 0, 4, misaligned, 0, 0},
    {"refill in LS1", DEVICE_LS0, DEVICE_LS0_LOADS, fresh_ls1, 0, 0, 0, 0, 0, 1, data_value(fresh, word)},
    {"cached line in LS1", DEVICE_LS0, DEVICE_LS0_LOADS, cached_ls1, 0, 0, 1, 0, 0, 1,
     data_value(cached, word)},
    {"refill in LS0, device load in LS1", DEVICE_LS1, DEVICE_LS1_LOADS, fresh_ls0, 0, 0, 0, 0, 0, 1,
     data_value(fresh + 1, word)},
    {"device loads in LS0 and LS1", DEVICE_LS0, DEVICE_LS0_LOADS, DEV_SCRATCH, 0, 0, 0, 33, DEV_SCRATCH, 0, 0},
    {"scratch load in LS0, counter load in LS1", DEVICE_LS1, DEVICE_LS1_LOADS, DEV_SCRATCH, 0, 0, 0,
     33, DEV_COUNTER, 0, 0},
    {"store drain, refill error in LS1", DEVICE_LS0_DRAIN, DEVICE_LS0_DRAIN_LOADS, error_address(round, 2),
     drain_error, wait, 0, 5, error_address(round, 2), 0, 0},
    {"store drain, refill in LS1", DEVICE_LS0_DRAIN, DEVICE_LS0_DRAIN_LOADS, fresh_drain, drain_refill,
     wait, 0, 0, 0, 1, data_value(fresh + 2, word)},
  };
  for (int i = 0; i < CASES; i++) {
    cases[i] = table[i];
  }
}

int main(void)
{
  struct device_case cases[CASES];
  int failures[CASES] = {0};
  int failed = 0;

  check((uint64_t)_end <= FREE_MEMORY, 3);
  native_setup();
  csr_write(CSR_DBTFWVEC, FIRMWARE_EXCEPTION);

  for (int round = 0; round < ROUNDS; round++) {
    round_cases(round, cases);
    for (int i = 0; i < CASES; i++) {
      if (!run(&cases[i], round, failures[i] == 0)) {
        failures[i]++;
        failed++;
      }
    }
  }
  native_off();

  // One line per failing case, then the total
  round_cases(0, cases);
  for (int i = 0; i < CASES; i++) {
    if (failures[i]) {
      printf_lite("device_firmware_refill: %s failed in %d of %d rounds\n", cases[i].name, failures[i], ROUNDS);
    }
  }
  printf_lite("device_firmware_refill: %d cases in each of %d rounds, %d runs failed, %lu guest traps\n", CASES,
              ROUNDS, failed, guest_traps);
  check(failed == 0 && guest_traps == 0, 2);
  return 0;
}
