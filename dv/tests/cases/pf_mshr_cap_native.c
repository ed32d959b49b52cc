// Row 23 in a native loop, with MSHRLIMIT at 15; the translated loop has a
// code page of its own
#define PF_PAIR_LOOP "xlate_pf_pair_loop"
#define PF_PAIR_SECTION ".text.translated"
#define PF_PAIR_LIMIT 15
#define PF_PAIR_NATIVE 1
#include "native.h"
#define PF_WARM_BASE 0x81800000ul
#include "prefetch_pairs.h"
