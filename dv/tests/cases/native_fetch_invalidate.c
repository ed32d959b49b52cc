// Lookup hits, and the firmware's change of a bucket entry followed by a TLC
// invalidate of that address, then of everything. fetch_probe returns 1 in
// guest mode; its first translation returns 2 and its second 3, so the value
// shows which code ran. A lookup misses while its refill is in flight, so the
// probe is called until the expected translation answers.
#include "lib.h"
#include "native.h"
#include "lod_csr.h"

#define FIRMWARE_VECTOR 0x80380c00ul
#define PROBE_FIRST     0x80380800ul
#define PROBE_SECOND    0x80380a00ul
#define CALLS           2000

uint64_t fetch_probe(void);
asm(".text\n"
    ".balign 16\n"
    ".globl fetch_probe\n"
    "fetch_probe:\n"
    "  li a0, 1\n"
    "  ret\n");

static volatile uint64_t request[5];

static uint64_t bucket_of(uint64_t va)
{
  uint64_t fold = ((va >> 1) & 0xffff) ^ ((va >> 17) & 0xffff) ^ ((va >> 33) & 0x7f);
  return NATIVE_HASH_BASE + (fold & ((1u << NATIVE_HASH_SIZE) - 1)) * 64;
}

// Calls the probe until it answers want; any answer outside allowed fails
static void expect_answer(uint64_t want, uint64_t allowed_other, int code)
{
  for (int i = 0; i < CALLS; i++) {
    uint64_t seen = fetch_probe();
    if (seen == want) {
      return;
    }
    check(seen == allowed_other, code + 1);
  }
  exit(code);
}

static void switch_entry(uint64_t native, uint64_t everything)
{
  uint64_t va = (uint64_t)fetch_probe;
  request[0] = bucket_of(va) + 8;
  request[1] = (native >> 4) | ((va >> 12) << 36);
  request[2] = va;
  request[3] = everything;
  request[4] = 0;
  csr_write(0x7cc, (uint64_t)request);
  for (int i = 0; i < 1000 && request[4] == 0; i++) {
  }
  check(request[4] == 1, 20);
}

int main(void)
{
  native_setup();
  csr_write(LOD_CSR_DBTUINTVEC, FIRMWARE_VECTOR);

  // With slow memory, refills are in flight when the micro-interrupt entry
  // and the invalidate advance the generation, and they install nothing.
  // The bench returns read data as it is when the beat leaves, so a refill
  // that were kept would bring the new entry: this part runs the drop under
  // the bound checker rather than telling it by value.
  check(fetch_probe() == 1, 10);
  switch_entry(PROBE_SECOND, 0);
  expect_answer(3, 1, 12);
  switch_entry(PROBE_FIRST, 0);

  expect_answer(2, 1, 2);
  switch_entry(PROBE_SECOND, 0);
  expect_answer(3, 1, 4);
  switch_entry(PROBE_FIRST, 1);
  expect_answer(2, 1, 6);

  native_off();
  check(fetch_probe() == 1, 8);
  return 0;
}
