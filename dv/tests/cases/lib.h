// Test program support: device registers, CSR helpers, console and exit
#ifndef LIB_H
#define LIB_H

#define DEVICE_BASE        0x40000000
#define DEV_EXIT           (DEVICE_BASE + 0x00)
#define DEV_CONSOLE        (DEVICE_BASE + 0x08)
#define DEV_MSIP           (DEVICE_BASE + 0x10)
#define DEV_MEIP           (DEVICE_BASE + 0x18)
#define DEV_SEIP           (DEVICE_BASE + 0x20)
#define DEV_COUNTER        (DEVICE_BASE + 0x28)
#define DEV_DELAY          (DEVICE_BASE + 0x30)
#define DEV_DELAY_MASK     (DEVICE_BASE + 0x38)
#define DEV_TIME           (DEVICE_BASE + 0x40)
#define DEV_RANDOM_MASK    (DEVICE_BASE + 0x48)
#define DEV_CYCLE          (DEVICE_BASE + 0x50)
#define DEV_RUNAHEAD_DELAY (DEVICE_BASE + 0x58)
#define DEV_RUNAHEAD_MASK  (DEVICE_BASE + 0x60)
#define DEV_RUNAHEAD_LENGTH (DEVICE_BASE + 0x68)
#define DEV_RUNAHEAD_STATUS (DEVICE_BASE + 0x70)
#define DEV_RUNAHEAD_COUNT (DEVICE_BASE + 0x78)
#define DEV_ENTRY_DELAY    (DEVICE_BASE + 0x80)
#define DEV_READ_COUNT     (DEVICE_BASE + 0x88)
#define DEV_READ_LOG       (DEVICE_BASE + 0x90)
#define DEV_ACCESS_LOG     (DEVICE_BASE + 0xc0)
#define DEV_OPEN_REFILLS   (DEVICE_BASE + 0xc8)
#define DEV_SCRATCH        (DEVICE_BASE + 0x100)

#define IRQ_LINE_MSI       1
#define IRQ_LINE_MEI       2
#define IRQ_LINE_SEI       4

#define MSTATUS_SIE        0x2
#define MSTATUS_MIE        0x8
#define MSTATUS_SPIE       0x20
#define MSTATUS_MPIE       0x80
#define MSTATUS_SPP        0x100
#define MSTATUS_MPP        0x1800
#define MSTATUS_FS_INITIAL 0x2000
#define MSTATUS_MPRV       0x20000
#define MSTATUS_SUM        0x40000
#define MSTATUS_MXR        0x80000
#define MSTATUS_TVM        0x100000
#define MSTATUS_TW         0x200000
#define MSTATUS_TSR        0x400000

#define CSR_MTIMECMP       0x7d0
#define CSR_STIMECMP       0x14d

#define TRAP_FRAME_BYTES   256

#ifdef __ASSEMBLER__

  .macro SAVE_FRAME
  sd x1, 1*8(sp)
  sd x3, 3*8(sp)
  sd x4, 4*8(sp)
  sd x5, 5*8(sp)
  sd x6, 6*8(sp)
  sd x7, 7*8(sp)
  sd x8, 8*8(sp)
  sd x9, 9*8(sp)
  sd x10, 10*8(sp)
  sd x11, 11*8(sp)
  sd x12, 12*8(sp)
  sd x13, 13*8(sp)
  sd x14, 14*8(sp)
  sd x15, 15*8(sp)
  sd x16, 16*8(sp)
  sd x17, 17*8(sp)
  sd x18, 18*8(sp)
  sd x19, 19*8(sp)
  sd x20, 20*8(sp)
  sd x21, 21*8(sp)
  sd x22, 22*8(sp)
  sd x23, 23*8(sp)
  sd x24, 24*8(sp)
  sd x25, 25*8(sp)
  sd x26, 26*8(sp)
  sd x27, 27*8(sp)
  sd x28, 28*8(sp)
  sd x29, 29*8(sp)
  sd x30, 30*8(sp)
  sd x31, 31*8(sp)
  .endm

  .macro RESTORE_FRAME
  ld x1, 1*8(sp)
  ld x3, 3*8(sp)
  ld x4, 4*8(sp)
  ld x5, 5*8(sp)
  ld x6, 6*8(sp)
  ld x7, 7*8(sp)
  ld x8, 8*8(sp)
  ld x9, 9*8(sp)
  ld x10, 10*8(sp)
  ld x11, 11*8(sp)
  ld x12, 12*8(sp)
  ld x13, 13*8(sp)
  ld x14, 14*8(sp)
  ld x15, 15*8(sp)
  ld x16, 16*8(sp)
  ld x17, 17*8(sp)
  ld x18, 18*8(sp)
  ld x19, 19*8(sp)
  ld x20, 20*8(sp)
  ld x21, 21*8(sp)
  ld x22, 22*8(sp)
  ld x23, 23*8(sp)
  ld x24, 24*8(sp)
  ld x25, 25*8(sp)
  ld x26, 26*8(sp)
  ld x27, 27*8(sp)
  ld x28, 28*8(sp)
  ld x29, 29*8(sp)
  ld x30, 30*8(sp)
  ld x31, 31*8(sp)
  .endm

#else

#include <stdint.h>
#include <stddef.h>

#define STR(x) #x
#define XSTR(x) STR(x)
#define csr_read(csr) ({ uint64_t v_; asm volatile ("csrr %0, " XSTR(csr) : "=r"(v_)); v_; })
#define csr_write(csr, val) ({ asm volatile ("csrw " XSTR(csr) ", %0" :: "rK"((uint64_t)(val))); })
#define csr_set(csr, val) ({ asm volatile ("csrs " XSTR(csr) ", %0" :: "rK"((uint64_t)(val))); })
#define csr_clear(csr, val) ({ asm volatile ("csrc " XSTR(csr) ", %0" :: "rK"((uint64_t)(val))); })

// Zero arrays placed in the image rather than in .bss. Start-up code clears
// .bss one store at a time, which costs a slow-memory refill per line.
#define IN_IMAGE __attribute__((section(".data.image")))

static inline void dev_write(uint64_t address, uint64_t value)
{
  *(volatile uint64_t *)address = value;
}

static inline uint64_t dev_read(uint64_t address)
{
  return *(volatile uint64_t *)address;
}

void exit(int code) __attribute__((noreturn));
void putchar_console(int c);
void puts_console(const char *s);
void printf_lite(const char *format, ...);
void check(int condition, int code);

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs);
uint64_t handle_strap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs);
extern char trap_entry[];
extern char strap_entry[];

void *memcpy(void *dest, const void *src, size_t n);
void *memset(void *dest, int c, size_t n);
int memcmp(const void *a, const void *b, size_t n);

#endif
#endif
