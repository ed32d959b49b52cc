// Row 23 with MSHRLIMIT at 15, so only the rule of three free MSHRs keeps
// the last two for the pair
#define PF_PAIR_LOOP "pf_pair_loop"
#define PF_PAIR_SECTION ".text"
#define PF_PAIR_LIMIT 15
#include "prefetch_pairs.h"
