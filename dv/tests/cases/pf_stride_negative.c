// Strided loads, 64 bytes apart downwards from the last line, with the prefetcher on
#define PF_DATA_PAGES 4
#define STRIDE -64
#define COUNT 256
#define START (4*4096-64)
#define USED_AT_LEAST 1
#include "prefetch_stride.h"
