// Strided loads 4096 bytes apart: the step lies outside the strides an entry
// can hold, so the prefetcher must make no request
#define PF_DATA_PAGES 16
#define STRIDE 4096
#define COUNT 16
#define START 0
#define USED_AT_LEAST 0
#include "prefetch_stride.h"
