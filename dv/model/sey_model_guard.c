#include <math.h>

#include "sey_model.h"

/* A link that restarts with unchanged transmitter timing comes back at the same arrival, so its new
   delay, taken from pin times against the pin-to-delay-line time measured at the hand-over, is a whole
   number of crossings and decides the range exactly. Any other timing leaves a band of one crossing
   on either side open. */
#define EXACT_TOLERANCE 0.02

int sm_guard_exact(double autod, int timing_known) {
  return timing_known && fabs(autod - nearbyint(autod)) < EXACT_TOLERANCE;
}

void sm_guard_range(double autod, int timing_known, int max_delay, int *in_range, int *out_range) {
  if (sm_guard_exact(autod, timing_known)) {
    long d = lrint(autod);
    *in_range = d >= 0 && d <= max_delay;
    *out_range = !*in_range;
    return;
  }
  *in_range = autod >= 1.0 && autod <= max_delay - 1.0;
  *out_range = autod < -1.5 || autod > max_delay + 1.5;
}
