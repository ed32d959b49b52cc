// Row 23 with MSHRLIMIT at its reset value of four
#define PF_PAIR_LOOP "pf_pair_loop"
#define PF_PAIR_SECTION ".text"
#define PF_PAIR_LIMIT 4
#include "prefetch_pairs.h"
