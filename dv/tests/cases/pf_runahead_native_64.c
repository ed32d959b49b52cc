// Native runahead figure at a 64-byte stride with the prefetcher on
#define STRIDE 64
#define PREFETCH 1
#include "runahead_native_kernel.h"
