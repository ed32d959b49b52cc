// Native runahead figure at a 4 KB stride with the prefetcher on
#define STRIDE 4096
#define PREFETCH 1
#include "runahead_native_kernel.h"
