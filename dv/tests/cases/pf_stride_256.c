// Strided loads, 256 bytes apart, with the prefetcher on
#define PF_DATA_PAGES 4
#define STRIDE 256
#define COUNT 64
#define START 0
#define USED_AT_LEAST 1
#include "prefetch_stride.h"
