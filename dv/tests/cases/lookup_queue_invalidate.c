// A TLC invalidate while the lookup refill queue is full of bucket reads. The
// probes are called back to back so that their misses fill the queue, and
// right behind them a software micro-interrupt enters the firmware, which
// points every probe entry at the second translation, cleans the bucket lines
// and invalidates the whole TLC. The memory takes read data at the AR
// handshake and returns it long after the invalidate, so a read that were kept
// would install the first translation, and a probe would answer 2.
#include "lookup_queue_flush.h"

static volatile uint64_t request[25];

static void fill_request(uint64_t native)
{
  for (int probe = 0; probe < PROBES; probe++) {
    request[probe] = entry_word1(probe);
    request[8 + probe] = word1_for(probe, native);
    request[16 + probe] = entry_word1(probe) & ~63ul;
  }
  request[24] = 0;
}

static void wait_done(int code)
{
  for (int i = 0; i < 1000 && request[24] == 0; i++) {
  }
  check(request[24] == 1, code);
}

int main(void)
{
  native_setup();
  csr_write(LOD_CSR_DBTUINTVEC, FIRMWARE_VECTOR);

  // A first firmware pass writes the entries unchanged, so that the firmware
  // code and the bucket lines are cached for the measured pass
  fill_request(0x80380000ul);
  for (int probe = 0; probe < PROBES; probe++) {
    request[8 + probe] = word1_for(probe, 0x80380000ul + 0x40ul * probe);
  }
  csr_write(0x7cc, (uint64_t)request);
  wait_done(2);

  // The probes, the table and the stack are warmed with the lookup off
  native_off();
  check(call_all() == 0x5555, 3);
  fill_request(PROBE_SECOND);

  native_setup();
  uint64_t answers = call_all();
  csr_write(0x7cc, (uint64_t)request);
  wait_done(4);
  check(answers == 0x5555, 5);

  expect_second(10);
  native_off();
  check((csr_read(LOD_CSR_DBTSTATUS) & LOD_DBTSTATUS_LOOKUPERR) == 0, 6);
  return 0;
}
