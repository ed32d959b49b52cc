// Decoder hand-over at predicted exits back to guest code, checked against the
// reference simulator at every commit point
#include "lib.h"
#include "native.h"
#include "exit_handover.h"

#define WARM_ROUNDS 40
#define SITE_ROUNDS 3

int main(void)
{
  native_setup();

  // The first rounds refill the lookup entries of both functions, which a
  // pause lets land
  uint64_t warm = handover_rounds(2);
  for (volatile int i = 0; i < 200; i++) {
  }
  warm += handover_rounds(WARM_ROUNDS);

  // The first visit of each site meets its jump cold, the later ones predicted
  int failed = 0;
  for (int round = 0; round < SITE_ROUNDS; round++) {
    failed |= handover_sites() != HANDOVER_EXPECTED;
  }
  native_off();
  return warm == (2 + WARM_ROUNDS) * (1 + (1ull << 16)) && !failed ? 0 : 1;
}
