// Console, exit and default trap handlers for the test programs
#include <stdarg.h>
#include "lib.h"

extern volatile uint64_t tohost;

void exit(int code)
{
  // The device register ends the simulation; tohost ends the reference run.
  dev_write(DEV_EXIT, (uint64_t)code);
  tohost = ((uint64_t)code << 1) | 1;
  for (;;) {
  }
}

void check(int condition, int code)
{
  if (!condition) {
    printf_lite("check %d failed\n", code);
    exit(code);
  }
}

void putchar_console(int c)
{
  *(volatile uint8_t *)DEV_CONSOLE = (uint8_t)c;
}

void puts_console(const char *s)
{
  while (*s) {
    putchar_console(*s++);
  }
}

static void put_unsigned(uint64_t value, unsigned base, int width)
{
  char digits[24];
  int count = 0;
  do {
    unsigned digit = value % base;
    digits[count++] = digit < 10 ? '0' + digit : 'a' + digit - 10;
    value /= base;
  } while (value);
  while (count < width) {
    digits[count++] = '0';
  }
  while (count) {
    putchar_console(digits[--count]);
  }
}

void printf_lite(const char *format, ...)
{
  va_list args;
  va_start(args, format);
  for (const char *p = format; *p; p++) {
    if (*p != '%') {
      putchar_console(*p);
      continue;
    }
    p++;
    int width = 0;
    while (*p >= '0' && *p <= '9') {
      width = width * 10 + (*p++ - '0');
    }
    int is_long = 0;
    while (*p == 'l') {
      is_long = 1;
      p++;
    }
    switch (*p) {
      case 'd': {
        int64_t value = is_long ? va_arg(args, int64_t) : va_arg(args, int);
        if (value < 0) {
          putchar_console('-');
          value = -value;
        }
        put_unsigned((uint64_t)value, 10, width);
        break;
      }
      case 'u':
        put_unsigned(is_long ? va_arg(args, uint64_t) : va_arg(args, unsigned), 10, width);
        break;
      case 'x':
        put_unsigned(is_long ? va_arg(args, uint64_t) : va_arg(args, unsigned), 16, width);
        break;
      case 's':
        puts_console(va_arg(args, const char *));
        break;
      case 'c':
        putchar_console(va_arg(args, int));
        break;
      default:
        putchar_console(*p);
        break;
    }
  }
  va_end(args);
}

__attribute__((weak)) uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  printf_lite("unexpected trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

__attribute__((weak)) uint64_t handle_strap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  printf_lite("unexpected supervisor trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0xc0 | (int)(cause & 0x3f));
}

// Plain byte loops, kept out of line so gcc does not turn them back into calls
__attribute__((weak, noinline)) void *memset(void *dest, int c, size_t n)
{
  uint8_t *d = dest;
  while (n--) {
    *d++ = (uint8_t)c;
    asm volatile ("");
  }
  return dest;
}

__attribute__((weak, noinline)) int memcmp(const void *a, const void *b, size_t n)
{
  const uint8_t *x = a;
  const uint8_t *y = b;
  for (size_t i = 0; i < n; i++) {
    if (x[i] != y[i]) {
      return x[i] < y[i] ? -1 : 1;
    }
  }
  return 0;
}
