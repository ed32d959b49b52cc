// A device counter load paired with a store to a translated page, in M-mode without translation
#include "profile.h"

#define BITMAP 0x80600000ul
#define PAGES 4
#define ROUNDS 32

// a0 the counter, a1 the store address, a2 the data; returns what the load
// wrote. The jump ahead of the pair starts a new bundle.
asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 64\n"
  "  .globl device_then_store\n"
  "device_then_store:\n"
  "  li t1, -1\n"
  "  j 1f\n"
  "1:\n"
  "  ld t1, 0(a0)\n"
  "  .globl device_then_store_at\n"
  "device_then_store_at:\n"
  "  sd a2, 0(a1)\n"
  "  mv a0, t1\n"
  "  ret\n"
  "  .option pop\n");

uint64_t device_then_store(uint64_t device, volatile uint64_t *address, uint64_t data);
extern char device_then_store_at[];

static uint64_t pages[PAGES][512] __attribute__((aligned(4096)));

static void set_bit(void *page)
{
  uint64_t ppn = (uint64_t)page >> 12;
  volatile uint8_t *byte = (volatile uint8_t *)(BITMAP + (ppn >> 3));
  *byte |= (uint8_t)(1u << (ppn & 7));
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  printf_lite("device_codemod: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(50);
}

int main(void)
{
  uint64_t seen = 0;
  int failed = 0;

  lod_csr_write(LOD_CSR_DBTBITMAP, BITMAP);
  firmware_setup(LOD_DBTCTRL_GUEST | LOD_DBTCTRL_NATIVE);

  for (int round = 0; round < ROUNDS; round++) {
    volatile uint64_t *address = &pages[round % PAGES][round / PAGES];
    uint64_t data = 0x1000 + round;
    set_bit(pages[round % PAGES]);
    asm volatile ("sfence.vma" ::: "memory");

    uint64_t before = dev_read(DEV_COUNTER);
    uint64_t value = device_then_store(DEV_COUNTER, address, data);
    uint64_t after = dev_read(DEV_COUNTER);

    // The micro-interrupt is taken at the store, so the load retires ahead
    // of it. The firmware clears the page's bit and the store then completes.
    int logged = log_wait(seen);
    volatile uint64_t *record = UINT_LOG_RECORD(seen);
    int good = logged && record[0] == LOD_UINT_CODE_MODIFIED && record[1] == (uint64_t)address
               && record[2] == (uint64_t)device_then_store_at && UINT_LOG_COUNT == seen + 1
               && value == before + 1 && after == before + 2 && *address == data;
    if (logged) {
      seen++;
    }
    if (!good && failed++ < 8) {
      printf_lite("device_codemod: round %d: %lu records, resume %lx, load %lu, counter %lu after %lu, "
                  "stored %lx\n", round, UINT_LOG_COUNT, logged ? record[2] : 0ul, value, after, before,
                  *address);
    }
  }

  lod_csr_write(LOD_CSR_DBTCTRL, LOD_DBTCTRL_GUEST);
  check(UINT_LOG_EXCEPTION == 0, 3);
  printf_lite("device_codemod: %d rounds, %d failed\n", ROUNDS, failed);
  check(failed == 0, 2);
  return 0;
}
