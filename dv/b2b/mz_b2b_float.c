/* Floating-point equalizer and slicer */
#include <math.h>
#include <string.h>

/* Keep C linkage where a C++ compiler builds this file for the DPI */
#ifdef __cplusplus
extern "C" {
#endif

#define CHIPS 2
#define PAIRS 4
#define FFE_TAPS 32
#define FFE_SPAN 16
#define DFE_TAPS 64
#define RESIDUAL_ONE 262144.0
#define FFE_ONE 262144.0
#define DFE_ONE 2097152.0

typedef struct {
  double residual0[FFE_SPAN];
  double residual1[FFE_SPAN];
  double ffe[FFE_TAPS];
  double dfe[DFE_TAPS + 1];
  double decision[DFE_TAPS + 1];
  double y;
  double a;
  double e;
} receiver_t;

static receiver_t receivers[CHIPS][PAIRS];

void mz_b2b_float_reset(int chip, int pair) {
  memset(&receivers[chip][pair], 0, sizeof(receiver_t));
}

/*
 * Symbol n from residual_0(n) and residual_1(n) (Q1.18). The reference tap
 * holds ref_value (Q5.18). data_mode selects the modulo slicer at bits per
 * symbol, else the 2-PAM slicer after the feedback sum. The adapt flags
 * apply the updates with e(n) for symbol n + 1.
 */
void mz_b2b_float_symbol(int chip, int pair, int residual0, int residual1, int ref_tap,
                         int ref_value, int ffe_adapt, int ffe_mu_shift, int dfe_adapt,
                         int dfe_mu_shift, int data_mode, int bits) {
  receiver_t *rx = &receivers[chip][pair];
  double z = 0.0;
  double sum = 0.0;
  double u[FFE_TAPS];

  /* Shift the residual history */
  memmove(&rx->residual0[1], &rx->residual0[0], (FFE_SPAN - 1) * sizeof(double));
  memmove(&rx->residual1[1], &rx->residual1[0], (FFE_SPAN - 1) * sizeof(double));
  rx->residual0[0] = residual0 / RESIDUAL_ONE;
  rx->residual1[0] = residual1 / RESIDUAL_ONE;

  /* Filter, with the reference tap fixed */
  rx->ffe[ref_tap] = ref_value / FFE_ONE;
  for (int i = 0; i < FFE_SPAN; i++) {
    u[2 * i] = rx->residual0[i];
    u[2 * i + 1] = rx->residual1[i];
  }
  for (int j = 0; j < FFE_TAPS; j++) z += rx->ffe[j] * u[j];

  /* Slice */
  if (data_mode) {
    double h = ldexp(1.0, -(bits + 1));
    rx->y = z;
    rx->a = 2.0 * h * floor(z / (2.0 * h)) + h;
  } else {
    for (int k = 1; k <= DFE_TAPS; k++) sum += rx->dfe[k] * rx->decision[k];
    rx->y = z - sum;
    rx->a = rx->y >= 0.0 ? 0.5 : -0.5;
  }
  rx->e = rx->y - rx->a;

  /* Adapt for the next symbol */
  if (ffe_adapt) {
    double step = ldexp(1.0, -ffe_mu_shift);
    for (int j = 0; j < FFE_TAPS; j++) {
      if (j != ref_tap) rx->ffe[j] -= step * rx->e * u[j];
    }
  }
  if (dfe_adapt && !data_mode) {
    double step = ldexp(1.0, -dfe_mu_shift);
    for (int k = 1; k <= DFE_TAPS; k++) rx->dfe[k] += step * rx->e * rx->decision[k];
  }

  /* Shift the decision history */
  memmove(&rx->decision[2], &rx->decision[1], (DFE_TAPS - 1) * sizeof(double));
  rx->decision[1] = data_mode ? 0.0 : rx->a;
}

double mz_b2b_float_e(int chip, int pair) {
  return receivers[chip][pair].e;
}

double mz_b2b_float_dfe(int chip, int pair, int tap) {
  return receivers[chip][pair].dfe[tap];
}

#ifdef __cplusplus
}
#endif
