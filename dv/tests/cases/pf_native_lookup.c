// The lookup-hit figure with the prefetcher on
#define PREFETCH 1
#include "native_lookup.c"
