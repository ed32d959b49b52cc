// Stride prefetcher control and counter checks for the prefetch tests
#ifndef PREFETCH_H
#define PREFETCH_H

#include "lib.h"
#include "lod_csr.h"

// dbtprefetch values
#define PREFETCH_CONTROL(distance, limit) \
  (LOD_DBTPREFETCH_ENABLE | ((uint64_t)(distance) << LOD_DBTPREFETCH_DISTANCE_SHIFT) | \
   ((uint64_t)(limit) << LOD_DBTPREFETCH_LIMIT_SHIFT))
#define PREFETCH_DEFAULT PREFETCH_CONTROL(4, 4)
#define PREFETCH_ANY     (~0ull)

// What the specification says the counters must show after a run. Every
// request is counted once, as issued or dropped, so their sum is known from
// the loads alone; the dropped ones include those that left the page. Runs
// with runahead retrain on replayed loads, so there the sum is not known
// (PREFETCH_ANY).
struct prefetch_expect {
  uint64_t requests;
  uint64_t dropped_at_least;
  uint64_t issued_at_most;
  int      used_equals_issued;
  uint64_t used_at_least;
};

struct prefetch_counts {
  uint64_t issued;
  uint64_t dropped;
  uint64_t used;
};

// The reference simulator has no prefetcher, so both routines return at once
// when marchid is not zero, and the comparison leaves out their records (their
// names start with native_setup, as in native.h). Registers they may leave
// different on the two sides are cleared by the wrappers below.
void native_setup_prefetch(uint64_t control);
void native_setup_prefetch_check(const struct prefetch_expect *expect, int code);
void native_setup_runahead(void);
void native_setup_prefetch_grew(int code);

#define PREFETCH_CLEAR_TEMPORARIES()                                            \
  asm volatile("li t0, 0\n li t1, 0\n li t2, 0\n li t3, 0\n li t4, 0\n"         \
               "li t5, 0\n li t6, 0\n li a0, 0\n li a1, 0\n li a2, 0\n"         \
               "li a3, 0\n li a4, 0\n li a5, 0\n li a6, 0\n li a7, 0\n"         \
               ::: "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a0", "a1", "a2", \
               "a3", "a4", "a5", "a6", "a7", "memory")

static inline void prefetch_on(uint64_t control)
{
  native_setup_prefetch(control);
  PREFETCH_CLEAR_TEMPORARIES();
}

static inline void prefetch_check(const struct prefetch_expect *expect, int code)
{
  native_setup_prefetch_check(expect, code);
  PREFETCH_CLEAR_TEMPORARIES();
}

// The last run issued and used more prefetches than the one before it
static inline void prefetch_grew(int code)
{
  native_setup_prefetch_grew(code);
  PREFETCH_CLEAR_TEMPORARIES();
}

// One table entry under the training rule of the interface specification
// (section "Stride prefetcher"), for the counts a run must show
struct prefetch_entry {
  int      valid;
  uint64_t last;
  int64_t  stride;
  int      count;
};

// Trains the entry with one load; returns 1 when the load makes a request,
// with *leaves set when that request leaves the load's page
static inline int prefetch_train(struct prefetch_entry *entry, uint64_t address, uint64_t distance,
                                 int *leaves)
{
  int64_t difference;
  int64_t offset;

  *leaves = 0;
  if (!entry->valid) {
    entry->valid = 1;
    entry->last = address & 0xffff;
    entry->stride = 0;
    entry->count = 0;
    return 0;
  }
  difference = (int16_t)(uint16_t)((address & 0xffff) - entry->last);
  if (difference == 0) {
    return 0;
  }
  if (difference >= -4096 && difference <= 4095 && difference == entry->stride) {
    entry->count += entry->count < 3;
  } else {
    entry->count = 0;
    entry->stride = difference >= -4096 && difference <= 4095 ? difference : 0;
  }
  entry->last = address & 0xffff;
  if (entry->count < 2 || entry->stride == 0) {
    return 0;
  }
  offset = (int64_t)(address & 0xfff) + (int64_t)distance * entry->stride;
  *leaves = offset < 0 || offset > 4095;
  return 1;
}

// Requests and page drops of one load stepping count times by stride from a
// fresh entry
static inline void prefetch_expect_stream(struct prefetch_expect *expect, uint64_t address,
                                          int64_t stride, uint64_t count, uint64_t distance)
{
  struct prefetch_entry entry = {0, 0, 0, 0};
  int leaves;

  expect->requests = 0;
  expect->dropped_at_least = 0;
  for (uint64_t i = 0; i < count; i++) {
    if (prefetch_train(&entry, address + i * (uint64_t)stride, distance, &leaves)) {
      expect->requests++;
      expect->dropped_at_least += leaves;
    }
  }
  expect->issued_at_most = expect->requests - expect->dropped_at_least;
  expect->used_equals_issued = 1;
  expect->used_at_least = 0;
}

#ifndef PREFETCH_NO_ROUTINES

// The routines below may call nothing, because every record outside them is
// compared with the reference. They print through the console register and
// end a failing run through the exit register themselves.
#define PREFETCH_INLINE static inline __attribute__((always_inline))

// Kept whole and under their own names, so the comparison can leave them out
#define PREFETCH_ROUTINE __attribute__((noinline, noclone))

PREFETCH_INLINE void prefetch_print(const char *text, uint64_t value, int last)
{
  char digits[24];
  int count = 0;
  for (const char *c = text; *c; c++) {
    *(volatile uint8_t *)DEV_CONSOLE = (uint8_t)*c;
  }
  *(volatile uint8_t *)DEV_CONSOLE = ' ';
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value);
  while (count) {
    *(volatile uint8_t *)DEV_CONSOLE = (uint8_t)digits[--count];
  }
  *(volatile uint8_t *)DEV_CONSOLE = last ? '\n' : ' ';
}

PREFETCH_INLINE void prefetch_fail(const char *text, uint64_t value, int code)
{
  prefetch_print(text, value, 1);
  *(volatile uint64_t *)DEV_EXIT = (uint64_t)code;
  for (;;) {
  }
}

struct prefetch_counts prefetch_last;
struct prefetch_counts prefetch_previous;

// Sets the control register and clears the three counters
PREFETCH_ROUTINE void native_setup_prefetch(uint64_t control)
{
  if (csr_read(marchid) != 0) {
    return;
  }
  lod_csr_write(LOD_CSR_DBTPFISSUED, 0);
  lod_csr_write(LOD_CSR_DBTPFDROPPED, 0);
  lod_csr_write(LOD_CSR_DBTPFUSED, 0);
  lod_csr_write(LOD_CSR_DBTPREFETCH, control);
}

// Runahead on with a miss timer of 16 cycles
PREFETCH_ROUTINE void native_setup_runahead(void)
{
  if (csr_read(marchid) != 0) {
    return;
  }
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 16);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
}

// Turns the prefetcher off, which drops the requests still waiting, so every
// request has been counted by the time the counters are read. The CSR write
// flushes the pipeline, so the reads come more than two cycles after it.
PREFETCH_ROUTINE void native_setup_prefetch_check(const struct prefetch_expect *expect, int code)
{
  if (csr_read(marchid) != 0) {
    return;
  }
  lod_csr_clear(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_ENABLE);
  prefetch_previous = prefetch_last;
  prefetch_last.issued = lod_csr_read(LOD_CSR_DBTPFISSUED);
  prefetch_last.dropped = lod_csr_read(LOD_CSR_DBTPFDROPPED);
  prefetch_last.used = lod_csr_read(LOD_CSR_DBTPFUSED);
  prefetch_print("prefetch: issued", prefetch_last.issued, 0);
  prefetch_print("dropped", prefetch_last.dropped, 0);
  prefetch_print("used", prefetch_last.used, 1);
  if (expect == 0) {
    return;
  }
  if (expect->requests != PREFETCH_ANY
      && prefetch_last.issued + prefetch_last.dropped != expect->requests) {
    prefetch_fail("prefetch: requests made", expect->requests, code);
  }
  if (prefetch_last.dropped < expect->dropped_at_least) {
    prefetch_fail("prefetch: dropped at least", expect->dropped_at_least, code + 1);
  }
  if (expect->requests != PREFETCH_ANY && prefetch_last.issued > expect->issued_at_most) {
    prefetch_fail("prefetch: issued at most", expect->issued_at_most, code + 2);
  }
  if (expect->used_equals_issued && prefetch_last.used != prefetch_last.issued) {
    prefetch_fail("prefetch: used is not issued, used", prefetch_last.used, code + 3);
  }
  if (prefetch_last.used < expect->used_at_least) {
    prefetch_fail("prefetch: used at least", expect->used_at_least, code + 4);
  }
}

PREFETCH_ROUTINE void native_setup_prefetch_grew(int code)
{
  if (csr_read(marchid) != 0) {
    return;
  }
  if (prefetch_last.issued <= prefetch_previous.issued) {
    prefetch_fail("prefetch: issued no more than before", prefetch_last.issued, code);
  }
  if (prefetch_last.used <= prefetch_previous.used) {
    prefetch_fail("prefetch: used no more than before", prefetch_last.used, code + 1);
  }
}

#endif

#endif
