// Stride prefetcher set-up, stream training and trap counting for the prefetch ordering tests
#ifndef PF_MODEL_H
#define PF_MODEL_H

#include "lib.h"
#include "lod_csr.h"

#define LINE_BYTES 64ul
#define WAY_BYTES 0x4000ul
#define PAGE_BYTES 0x1000ul
#define BUSERR_CAUSE ((1ul << 63) | LOD_IRQ_BUSERR)

#define PF_UNUSED __attribute__((unused))

static volatile uint64_t load_faults PF_UNUSED;
static volatile uint64_t store_faults PF_UNUSED;
static volatile uint64_t bus_interrupts PF_UNUSED;
static volatile uint64_t last_tval PF_UNUSED;
static volatile uint64_t last_status PF_UNUSED;
static int first_failure PF_UNUSED;

// Turning the prefetcher on after it was off starts from an empty table, so
// every stream trained afterwards begins afresh
static inline void prefetch_on(uint64_t distance, uint64_t limit)
{
  lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_ENABLE
                | (distance << LOD_DBTPREFETCH_DISTANCE_SHIFT)
                | (limit << LOD_DBTPREFETCH_LIMIT_SHIFT));
}

static inline void prefetch_off(void)
{
  lod_csr_write(LOD_CSR_DBTPREFETCH, LOD_DBTPREFETCH_RESET);
}

static inline void prefetch_restart(uint64_t distance, uint64_t limit)
{
  prefetch_off();
  prefetch_on(distance, limit);
}

static inline uint64_t prefetch_issued(void)
{
  return lod_csr_read(LOD_CSR_DBTPFISSUED);
}

static inline uint64_t prefetch_dropped(void)
{
  return lod_csr_read(LOD_CSR_DBTPFDROPPED);
}

static inline uint64_t prefetch_used(void)
{
  return lod_csr_read(LOD_CSR_DBTPFUSED);
}

static inline uint64_t cycles(void)
{
  return csr_read(cycle);
}

// No load or store while waiting, so the tag ports stay idle and nothing trains
static inline void wait_cycles(uint64_t count)
{
  uint64_t start = cycles();
  while (cycles() - start < count) {
  }
}

// One load instruction reads count doublewords, stride bytes apart, so the
// prefetcher sees one stream. On an empty table the fourth load makes the
// first request, for the line DISTANCE strides beyond its own address, and
// every later load one more.
static void __attribute__((noinline, noclone, unused)) train(uint64_t base, int64_t stride, uint64_t count)
{
  uint64_t sink;
  asm volatile (
    "1:\n"
    "  ld %[sink], 0(%[address])\n"
    "  add %[address], %[address], %[stride]\n"
    "  addi %[count], %[count], -1\n"
    "  bnez %[count], 1b\n"
    : [address] "+r"(base), [count] "+r"(count), [sink] "=&r"(sink)
    : [stride] "r"(stride)
    : "memory");
}

// Brings lines into the D-cache; call it with the prefetcher off
static void PF_UNUSED warm(uint64_t base, int64_t stride, uint64_t count)
{
  for (uint64_t i = 0; i < count; i++) {
    (void)*(volatile uint64_t *)(base + i * stride);
  }
  asm volatile ("fence" ::: "memory");
}

static inline uint64_t load_word(uint64_t address)
{
  return *(volatile uint64_t *)address;
}

static inline void store_word(uint64_t address, uint64_t value)
{
  *(volatile uint64_t *)address = value;
}

// A failed check is reported and the test goes on, so that every case is seen
static void PF_UNUSED expect_equal(const char *what, uint64_t seen, uint64_t wanted, int code)
{
  if (seen != wanted) {
    printf_lite("%s: read %lx, expected %lx (case %d)\n", what, seen, wanted, code);
    if (!first_failure) {
      first_failure = code;
    }
  }
}

// Load and store access faults are counted and skipped; the bus-error
// interrupt is counted and its status cleared
#ifndef PF_MODEL_OWN_TRAP
uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == BUSERR_CAUSE) {
    bus_interrupts++;
    last_status = lod_csr_read(LOD_CSR_DBTSTATUS);
    lod_csr_write(LOD_CSR_DBTSTATUS, 0);
    return epc;
  }
  if (cause == 5 || cause == 7) {
    if (cause == 5) {
      load_faults++;
    } else {
      store_faults++;
    }
    last_tval = tval;
    uint16_t low = *(uint16_t *)epc;
    return epc + ((low & 3) == 3 ? 4 : 2);
  }
  printf_lite("unexpected trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}
#endif

static inline void enable_bus_interrupt(void)
{
  csr_set(mie, LOD_MIP_BUSERR);
  csr_set(mstatus, MSTATUS_MIE);
}

#endif
