// Hot-target micro-interrupts in guest mode: threshold 1, the largest
// threshold, changes of threshold in mid-count, a request held while
// micro-interrupts are not taken and the ones dropped behind it, and a
// software request taken ahead of a pending predictor request. The firmware
// routine logs every micro-interrupt, and the program checks the log.
#include "profile.h"

static uint64_t seen;

static void expect_record(uint64_t cause, uint64_t address, int code)
{
  if (!log_wait(seen)) {
    printf_lite("profile_hot: step %d: no record %lu\n", code, seen);
    exit(code);
  }
  volatile uint64_t *record = UINT_LOG_RECORD(seen);
  if (record[0] != cause || record[1] != address) {
    printf_lite("profile_hot: step %d: record %lu cause %lu address %lx, expected %lu %lx\n", code,
                seen, record[0], record[1], cause, address);
    exit(code);
  }
  seen++;
}

static void expect_quiet(int code)
{
  (void)log_wait(seen);
  if (UINT_LOG_COUNT != seen) {
    volatile uint64_t *record = UINT_LOG_RECORD(seen);
    printf_lite("profile_hot: step %d: unexpected record cause %lu address %lx\n", code,
                record[0], record[1]);
    exit(code);
  }
}

static void threshold(uint64_t value)
{
  lod_csr_write(LOD_CSR_DBTHOT, value);
}

int main(void)
{
  uint64_t head = (uint64_t)hot_loop_head;
  firmware_setup(LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE);

  // The largest threshold: the 65,535th transfer since the last report
  threshold(0xffff);
  hot_loop(65535);
  expect_quiet(2);
  hot_loop(2);
  expect_record(LOD_UINT_HOT, head, 3);
  expect_quiet(4);

  // Threshold lowered below the count: the next count raises
  threshold(10);
  hot_loop(6);
  expect_quiet(5);
  threshold(3);
  hot_loop(2);
  expect_record(LOD_UINT_HOT, head, 6);
  hot_loop(4);
  expect_record(LOD_UINT_HOT, head, 7);
  expect_quiet(8);

  // Threshold raised in mid-count: the count goes on to the new value
  threshold(8);
  hot_loop(6);
  expect_quiet(9);
  hot_loop(4);
  expect_record(LOD_UINT_HOT, head, 10);
  threshold(5);
  hot_loop(4);
  expect_quiet(11);
  threshold(20);
  hot_loop(11);
  expect_quiet(12);
  hot_loop(8);
  expect_record(LOD_UINT_HOT, head, 13);
  expect_quiet(14);

  // Threshold 1: every taken transfer raises; the jumps are far enough apart
  // for each request to be taken before the next
  threshold(1);
  spaced_jumps();
  expect_record(LOD_UINT_HOT, (uint64_t)spaced_target1, 15);
  expect_record(LOD_UINT_HOT, (uint64_t)spaced_target2, 16);
  expect_record(LOD_UINT_HOT, (uint64_t)spaced_target3, 17);
  expect_record(LOD_UINT_HOT, (uint64_t)spaced_target4, 18);
  for (uint64_t i = seen - 4; i < seen; i++) {
    uint64_t target = UINT_LOG_RECORD(i)[1];
    uint64_t resume = UINT_LOG_RECORD(i)[2];
    if (resume < target || resume > target + 16 * 4) {
      printf_lite("profile_hot: resumed at %lx after target %lx\n", resume, target);
      exit(19);
    }
  }
  expect_quiet(20);

  // With native execution off nothing is taken: the first request stays
  // pending and the three after it are dropped
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_NATIVE);
  spaced_jumps();
  expect_quiet(21);

  // A software request waits beside it; its second write replaces the
  // address. Once native execution is on, the software request goes first
  // and the predictor's request follows after the firmware returns.
  lod_csr_write(LOD_CSR_DBTSWUINT, 0x1230);
  lod_csr_write(LOD_CSR_DBTSWUINT, 0x4560);
  check((lod_csr_read(LOD_CSR_DBTSWUINT) & 1) == 1, 22);
  expect_quiet(23);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_NATIVE);
  expect_record(LOD_UINT_SOFTWARE, 0x4560, 24);
  expect_record(LOD_UINT_HOT, (uint64_t)spaced_target1, 25);
  expect_quiet(26);
  check((lod_csr_read(LOD_CSR_DBTSWUINT) & 1) == 0, 27);

  // Threshold 0 turns counting off
  threshold(0);
  spaced_jumps();
  hot_loop(40);
  expect_quiet(28);

  check(UINT_LOG_EXCEPTION == 0, 29);
  lod_csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST);
  printf_lite("profile_hot: %lu micro-interrupts\n", seen);
  return 0;
}
