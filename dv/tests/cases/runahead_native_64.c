// Native runahead figure at a 64-byte stride
#define STRIDE 64
#include "runahead_native_kernel.h"
