// Integer sorting: quicksort and insertion sort of a pseudo-random array
#include "lib.h"

#define COUNT 120

static int64_t values[COUNT];
static int32_t small[COUNT];

static uint64_t state = 0x9e3779b97f4a7c15ull;

static uint64_t next_random(void)
{
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

static void quicksort(int64_t *a, int low, int high)
{
  while (low < high) {
    int64_t pivot = a[(low + high) / 2];
    int i = low;
    int j = high;
    while (i <= j) {
      while (a[i] < pivot) {
        i++;
      }
      while (a[j] > pivot) {
        j--;
      }
      if (i <= j) {
        int64_t t = a[i];
        a[i] = a[j];
        a[j] = t;
        i++;
        j--;
      }
    }
    if (j - low < high - i) {
      quicksort(a, low, j);
      low = i;
    } else {
      quicksort(a, i, high);
      high = j;
    }
  }
}

static void insertion_sort(int32_t *a, int count)
{
  for (int i = 1; i < count; i++) {
    int32_t key = a[i];
    int j = i - 1;
    while (j >= 0 && a[j] > key) {
      a[j + 1] = a[j];
      j--;
    }
    a[j + 1] = key;
  }
}

int main(void)
{
  int64_t sum = 0;
  for (int i = 0; i < COUNT; i++) {
    values[i] = (int64_t)next_random();
    small[i] = (int32_t)(next_random() % 1000) - 500;
    sum += values[i];
  }
  quicksort(values, 0, COUNT - 1);
  insertion_sort(small, COUNT);
  int64_t check_sum = 0;
  for (int i = 0; i < COUNT; i++) {
    check_sum += values[i];
    if (i > 0) {
      check(values[i - 1] <= values[i], 2);
      check(small[i - 1] <= small[i], 3);
    }
  }
  check(sum == check_sum, 4);
  printf_lite("sorted %d values, median %ld\n", COUNT, values[COUNT / 2]);
  return 0;
}
