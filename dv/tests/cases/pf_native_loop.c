// The micro-ops figure with the prefetcher on
#define PREFETCH 1
#include "native_loop.c"
