// The dense native stream with runahead on, so that its misses start native
// episodes
#define TRIAD_RUNAHEAD 1
#define TRIAD_NAME     "pf_stream_native_runahead"
#include "prefetch_triad.h"
