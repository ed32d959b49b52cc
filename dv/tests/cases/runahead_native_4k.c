// Native runahead figure at a 4 KB stride
#define STRIDE 4096
#include "runahead_native_kernel.h"
