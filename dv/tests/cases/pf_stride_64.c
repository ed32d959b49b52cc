// Strided loads, 64 bytes apart, with the prefetcher on
#define PF_DATA_PAGES 4
#define STRIDE 64
#define COUNT 256
#define START 0
#define USED_AT_LEAST 1
#include "prefetch_stride.h"
