# The guest IPC figure with the prefetcher on
#define PREFETCH 1
#include "ipc.S"
