// Single and double arithmetic, conversions, compares and flags
#include "lib.h"

static volatile double dv[8] = {1.5, -2.25, 3.0e10, 1.0e-300, 0.1, 7.0, -0.0, 123456.789};
static volatile float fv[8] = {1.5f, -2.25f, 3.0e10f, 1.0e-30f, 0.1f, 7.0f, -0.0f, 1234.5f};

static uint64_t flags(void)
{
  uint64_t value;
  asm volatile ("frflags %0" : "=r"(value));
  asm volatile ("fsflags x0");
  return value;
}

int main(void)
{
  uint64_t mix = 0;
  double dsum = 0;
  float fsum = 0;
  for (int i = 0; i < 8; i++) {
    for (int j = 0; j < 8; j++) {
      double a = dv[i];
      double b = dv[j];
      float x = fv[i];
      float y = fv[j];
      dsum += a * b + a / (b == 0 ? 3.0 : b) - __builtin_fma(a, b, 1.0);
      fsum += x * y - x / (y == 0 ? 3.0f : y) + __builtin_fmaf(x, y, -1.0f);
      mix = mix * 31 + (a < b) + 2 * (a <= b) + 4 * (a == b) + 8 * (x < y);
      mix += flags();
    }
    mix += (uint64_t)(int64_t)dv[i] + (uint64_t)(uint32_t)(int32_t)fv[i];
    mix += flags();
    double root;
    float froot;
    double magnitude = dv[i] < 0 ? -dv[i] : dv[i];
    float fmagnitude = fv[i] < 0 ? -fv[i] : fv[i];
    asm volatile ("fsqrt.d %0, %1" : "=f"(root) : "f"(magnitude));
    asm volatile ("fsqrt.s %0, %1" : "=f"(froot) : "f"(fmagnitude));
    dsum += root;
    fsum += froot;
    mix += flags();
    uint64_t class_d;
    uint64_t class_s;
    asm volatile ("fclass.d %0, %1" : "=r"(class_d) : "f"(dv[i]));
    asm volatile ("fclass.s %0, %1" : "=r"(class_s) : "f"(fv[i]));
    mix += class_d << 10 | class_s;
  }
  double d = dsum;
  float f = fsum;
  mix += (uint64_t)(float)d + (uint64_t)(double)f;
  mix += (uint64_t)__builtin_fmin(d, (double)f) + (uint64_t)__builtin_fmaxf(f, 2.0f);
  uint64_t bits;
  asm volatile ("fmv.x.d %0, %1" : "=r"(bits) : "f"(d));
  mix ^= bits;
  asm volatile ("fmv.x.w %0, %1" : "=r"(bits) : "f"(f));
  mix ^= bits;
  // Rounding modes on a conversion
  int64_t r;
  double half = 2.5;
  asm volatile ("fcvt.l.d %0, %1, rne" : "=r"(r) : "f"(half));
  mix += r;
  asm volatile ("fcvt.l.d %0, %1, rup" : "=r"(r) : "f"(half));
  mix += r;
  asm volatile ("fcvt.w.d %0, %1, rdn" : "=r"(r) : "f"(-half));
  mix += r;
  mix += flags();
  printf_lite("fp mix %lx\n", mix);
  return 0;
}
