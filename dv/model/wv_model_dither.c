#include "wv_model.h"

static int accumulator[8];

void wvm_dither_reset(void) {
  for (int n = 0; n < 8; n++) accumulator[n] = 0;
}

int wvm_dither_step(int phase, int taps) {
  int *sd = &accumulator[phase & 7];
  int sum = *sd + (taps & 15);
  int code = ((taps >> 4) & 31) + ((sum >> 4) & 1);

  *sd = sum & 15;
  return code < 31 ? code : 31;
}

int wvm_dither_state(int phase) { return accumulator[phase & 7]; }
