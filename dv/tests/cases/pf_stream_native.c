// The dense native stream outside runahead
#define TRIAD_RUNAHEAD 0
#define TRIAD_NAME     "pf_stream_native"
#include "prefetch_triad.h"
