/* Musanze-EC floating-point receive chain */

/*
 * Included by mz_model.c after the fixed-point receive models. Every value
 * keeps the scale of its fixed-point twin (an LSB of the fixed-point format
 * is 1.0 here), so every step size, shift and gain is the same; only the
 * rounding, saturation, wrapping and the reciprocal's approximation are
 * left out.
 */

#define FLT_THETA_PERIOD 4294967296.0

/* 2^shift, shift 0 to 62, without the maths library that the simulator
   may not link */
static double float_power2(int shift) { return (double)((int64_t)1 << shift); }

static double float_floor(double value) {
  double whole = (double)(int64_t)value;
  return whole > value ? whole - 1.0 : whole;
}

typedef struct {
  /* Settings copied from the fixed-point model */
  echo_config echo;
  rxd_config rxd;

  /* Front end and echo canceller */
  double dc;
  double coef[EC_PHASES][EC_TAPS];
  double x_line[EC_TAPS + 1];
  double xf_line[EC_PHASES][EC_TAPS];
  double xf0_last;
  double xf1_last;
  double xf1_older;
  double echo1_next;
  double power;
  double gain;
  double delta[EC_PHASES];
  int source;
  int tx_on;
  int guard;
  int prev_state;
  int64_t gear_count;

  /* Equalizers and slicer */
  double ffe[FFE_TAPS];
  double dfe[PRE_TAPS];
  double res0[RXD_HISTORY];
  double res1[RXD_HISTORY];
  double decisions[RXD_DEC_HISTORY];
  double y_last;
  double a_last;
  double e_last;
  int ffe_adapt;
  int dfe_adapt;

  /* Timing loop */
  double theta;
  double integ;
  int detector;
  int leak_shift;
  int balance_sign;
  double ref_last;
  double line_last;
  double line[PRE_TAPS + 1];

  /* Slicer MSE in data mode */
  double mse_sum;
  int mse_count;
} float_model;

static float_model floats[MAX_PAIRS];

void mz_model_float_reset(int pair) {
  float_model *f;

  if (!pair_get(pair, "mz_model_float_reset: bad pair")) return;
  f = &floats[pair];
  memset(f, 0, sizeof(*f));
  f->prev_state = STATE_IDLE;
  f->echo = echo_configs[pair];
  f->rxd = rxd_configs[pair];
  f->ffe[f->rxd.ref_tap] = f->rxd.ref_value;
}

void mz_model_float_config(int pair) {
  if (!pair_get(pair, "mz_model_float_config: bad pair")) return;
  floats[pair].echo = echo_configs[pair];
  floats[pair].rxd = rxd_configs[pair];
}

static double float_front_end(float_model *f, int sample, int started) {
  double s = started ? sample : 0.0;
  double w = s - f->dc / (1 << DC_SAMPLE_SHIFT);

  if (started) {
    f->dc += (s * (1 << DC_SAMPLE_SHIFT) - f->dc) /
             float_power2(f->echo.dc_shift);
  }
  return w * f->echo.rx_gain / (1 << DG_SHIFT);
}

/* One half of the pass, filtering first and then updating */
static double float_echo_half(float_model *f, int q, double xf_new,
                              int updating) {
  double shifted_xf[EC_TAPS];
  double sum = 0.0;
  int k;

  shifted_xf[0] = xf_new;
  for (k = 1; k < EC_TAPS; k++) shifted_xf[k] = f->xf_line[q][k - 1];

  for (k = 0; k < EC_TAPS; k++) sum += f->coef[q][k] * f->x_line[k];

  for (k = 0; k < EC_TAPS; k++) {
    if (updating) {
      double operand = f->source == SOURCE_RESIDUAL ? f->x_line[k + 1]
                                                    : shifted_xf[k];
      f->coef[q][k] += f->delta[q] * operand / (1 << EC_UPDATE_SHIFT);
    }
    f->xf_line[q][k] = shifted_xf[k];
  }
  return sum / (1 << EC_ECHO_SHIFT);
}

/* Detectors of the timing study. FLOAT_DETECTOR_Y is the specified one. */
#define FLOAT_DETECTOR_Y 0
#define FLOAT_DETECTOR_REFERENCE 1
#define FLOAT_DETECTOR_BALANCE 2
#define FLOAT_DETECTOR_GRADIENT 3
#define FLOAT_DETECTORS 4

void mz_model_float_timing(int pair, int detector, int leak_shift,
                           int balance_sign) {
  float_model *f;

  if (!pair_get(pair, "mz_model_float_timing: bad pair")) return;
  if (detector < 0 || detector >= FLOAT_DETECTORS) {
    model_error("mz_model_float_timing: detector not 0 to 3", pair, detector);
    return;
  }
  if (leak_shift < 0 || leak_shift > 62) {
    model_error("mz_model_float_timing: leak shift not 0 to 62", pair,
                leak_shift);
    return;
  }
  f = &floats[pair];
  f->detector = detector;
  f->leak_shift = leak_shift;
  f->balance_sign = balance_sign < 0 ? -1 : 1;
}

/* Export word of feedback tap k, as mz_model_rxd_export_tap gives it */
int mz_model_float_export_tap(int pair, int tap) {
  double word;

  if (!pair_get(pair, "mz_model_float_export_tap: bad pair")) return 0;
  if (tap < 1 || tap > PRE_TAPS) {
    model_error("mz_model_float_export_tap: tap not 1 to 64", pair, tap);
    return 0;
  }
  word = float_floor(floats[pair].dfe[tap - 1] / (1 << RXD_EXPORT_SHIFT) + 0.5);
  if (word > 32767.0) return 32767;
  if (word < -32768.0) return -32768;
  return (int)word;
}

static double float_input(const float_model *f, int tap) {
  return (tap & 1) ? f->res1[tap >> 1] : f->res0[tap >> 1];
}

static double float_sigma(double decision) {
  return decision == RXD_HALF ? 1.0 : -1.0;
}

void mz_model_float_symbol(int pair, int state, int d1, int d0,
                           int adc_started, int x, int on, int guard,
                           int ffe_on, int rx_bits, int data_mode, double *y,
                           double *e) {
  float_model *f;
  const rxd_config *c;
  int updating;
  int gear_entry;
  int source;
  double mu;
  double dg1;
  double dg0;
  double r1;
  double r0;
  double echo0;
  double z = 0.0;
  double a;
  double detector;
  double reference;
  double line;
  int j;
  int k;

  *y = 0.0;
  *e = 0.0;
  if (!pair_get(pair, "mz_model_float_symbol: bad pair")) return;
  f = &floats[pair];
  c = &f->rxd;
  if (rx_bits < MIN_TX_BITS || rx_bits > MAX_TX_BITS) {
    model_error("mz_model_float_symbol: rx_bits not 3 to 6", pair, rx_bits);
    rx_bits = rx_bits < MIN_TX_BITS ? MIN_TX_BITS : MAX_TX_BITS;
  }

  /* Shift in x(n) */
  memmove(&f->x_line[1], &f->x_line[0], EC_TAPS * sizeof(f->x_line[0]));
  f->x_line[0] = x;

  /* Phase 1 sample and its residual delta */
  dg1 = float_front_end(f, d1, adc_started);
  r1 = dg1 - f->echo1_next;
  if (f->source == SOURCE_RESIDUAL) {
    f->delta[1] = f->gain * r1 / (1 << DELTA_SHIFT);
  }

  /* Pass n */
  updating = f->source != SOURCE_NONE && f->tx_on == TX_ON_FULL &&
             !f->guard && !f->echo.freeze;
  gear_entry = state == STATE_ECHO_TRAIN && f->prev_state != STATE_ECHO_TRAIN;
  if (gear_entry) f->gear_count = 0;
  echo0 = float_echo_half(f, 0, f->xf0_last, updating);
  f->echo1_next = float_echo_half(f, 1, f->xf1_older, updating);
  if (updating && !gear_entry) f->gear_count++;

  /* Phase 0 sample, step control */
  dg0 = float_front_end(f, d0, adc_started);
  r0 = dg0 - echo0;
  f->tx_on = on ? (f->tx_on < TX_ON_FULL ? f->tx_on + 1 : TX_ON_FULL) : 0;
  source = error_source(state);
  if (source == SOURCE_DECISION) {
    f->power += ((f->xf0_last * f->xf0_last + f->xf1_older * f->xf1_older) /
                     2 -
                 f->power) /
                float_power2(f->echo.leak_shift);
  } else {
    f->power += ((double)x * x * (1 << POWER_SCALE) - f->power) /
                float_power2(f->echo.leak_shift);
  }
  mu = state == STATE_ECHO_TRAIN
           ? f->echo.mu_gear[gear_of(&f->echo, f->gear_count)]
           : f->echo.mu_track;
  /* g keeps its fixed-point ceiling, which limits the first steps of a
     gear as the design does */
  f->gain = mu * float_power2(source == SOURCE_DECISION ? 22 : 31) /
            (f->power / (1 << DIVISOR_SHIFT) + f->echo.eps);
  if (f->gain > (double)(((uint32_t)1 << GAIN_BITS) - 1u)) {
    f->gain = (double)(((uint32_t)1 << GAIN_BITS) - 1u);
  }

  /* Equalizer and feedback updates with e(n - 1) */
  if (f->ffe_adapt) {
    for (j = 0; j < FFE_TAPS; j++) {
      if (j == c->ref_tap) continue;
      f->ffe[j] -= f->e_last * float_input(f, j) /
                   float_power2(RXD_FFE_STEP_SHIFT + c->ffe_mu);
      if (f->leak_shift) f->ffe[j] -= f->ffe[j] / float_power2(f->leak_shift);
    }
  }
  if (f->dfe_adapt) {
    double step =
        f->e_last * (1 << RXD_DFE_STEP_SCALE) / float_power2(c->dfe_mu);
    for (k = 1; k <= PRE_TAPS; k++) {
      f->dfe[k - 1] += float_sigma(f->decisions[k]) * step;
    }
  }

  /* Equalizer */
  memmove(&f->res0[1], &f->res0[0], (RXD_HISTORY - 1) * sizeof(f->res0[0]));
  memmove(&f->res1[1], &f->res1[0], (RXD_HISTORY - 1) * sizeof(f->res1[0]));
  f->res0[0] = r0;
  f->res1[0] = r1;
  f->ffe[c->ref_tap] = c->ref_value;
  for (j = 0; j < FFE_TAPS; j++) z += f->ffe[j] * float_input(f, j);
  z /= 1 << RXD_FFE_SHIFT;

  /* Slicer */
  if (data_mode) {
    double two_h = float_power2(RXD_H_SHIFT - rx_bits + 1);
    *y = z;
    a = two_h * float_floor(z / two_h) + two_h / 2;
  } else {
    double feedback = 0.0;
    for (k = 1; k <= PRE_TAPS; k++) {
      feedback += float_sigma(f->decisions[k - 1]) * f->dfe[k - 1];
    }
    *y = z - feedback / (1 << RXD_S_SHIFT);
    a = *y >= 0 ? RXD_HALF : -RXD_HALF;
  }
  *e = *y - a;

  /* Timing detector */
  reference = c->ref_value * float_input(f, c->ref_tap) / (1 << RXD_FFE_SHIFT);
  line = a;
  if (data_mode) {
    /* Rebuild the far end's precoder output from the tentative decision and
       the exported taps, because the line no longer carries a(n) */
    double feedback = 0.0;
    for (k = 1; k <= PRE_TAPS; k++) {
      feedback += f->dfe[k - 1] * f->line[k] / RXD_HALF;
    }
    line = a - feedback / (1 << RXD_S_SHIFT);
    line -= 65536.0 * float_floor((line + 32768.0) / 65536.0);
  }
  if (f->detector == FLOAT_DETECTOR_REFERENCE) {
    detector = (f->line_last * reference - line * f->ref_last) /
               (1 << RXD_DETECTOR_SHIFT);
  } else if (f->detector == FLOAT_DETECTOR_GRADIENT) {
    /* Step the phase down the slope of e^2, with dz/dTheta from the central
       differences of the equalizer's inputs */
    double slope = 0.0;
    for (j = 1; j < FFE_TAPS - 1; j++) {
      slope += f->ffe[j] * (float_input(f, j - 1) - float_input(f, j + 1));
    }
    slope /= 1 << RXD_FFE_SHIFT;
    detector = -*e * slope / (1 << RXD_DETECTOR_SHIFT);
  } else if (f->detector == FLOAT_DETECTOR_BALANCE && c->ref_tap > 0 &&
             c->ref_tap < FFE_TAPS - 1) {
    detector = f->balance_sign * 8192.0 *
               (f->ffe[c->ref_tap - 1] - f->ffe[c->ref_tap + 1]) / c->ref_value;
  } else {
    detector = (f->a_last * *y - a * f->y_last) / (1 << RXD_DETECTOR_SHIFT);
  }
  f->ref_last = reference;
  f->line_last = line;
  memmove(&f->line[2], &f->line[1], (PRE_TAPS - 1) * sizeof(f->line[0]));
  f->line[1] = line;
  if (rxd_state_clears_timing(state)) {
    f->theta = 0.0;
    f->integ = 0.0;
  } else if (state != STATE_ECHO_TRAIN && !guard) {
    f->integ = c->i_en ? f->integ + detector * float_power2(c->ki) : 0.0;
    f->theta += detector * float_power2(c->kp) + f->integ;
    f->theta -= FLT_THETA_PERIOD * float_floor(f->theta / FLT_THETA_PERIOD);
  }

  /* Decision deltas of symbol n and the filtered symbols */
  f->delta[0] = 0.0;
  f->delta[1] = 0.0;
  if (source == SOURCE_RESIDUAL) {
    f->delta[0] = f->gain * r0 / (1 << DELTA_SHIFT);
  } else if (source == SOURCE_DECISION) {
    f->delta[0] = f->gain * *e * (1 << ERR_SHIFT) / (1 << DELTA_SHIFT);
    f->delta[1] = f->delta[0];
  }
  f->xf1_older = f->xf1_last;
  f->xf0_last = 0.0;
  f->xf1_last = 0.0;
  for (j = 0; j < XF_TAPS; j++) {
    f->xf0_last += f->ffe[2 * j] * f->x_line[j];
    f->xf1_last += f->ffe[2 * j + 1] * f->x_line[j];
  }
  f->xf0_last /= 1 << XF_SHIFT;
  f->xf1_last /= 1 << XF_SHIFT;

  /* Keep what symbol n + 1 needs */
  f->ffe_adapt = rxd_state_adapts_ffe(state) && ffe_on && !guard;
  f->dfe_adapt = rxd_state_adapts_dfe(state) && ffe_on && !guard && !data_mode;
  f->e_last = *e;
  f->y_last = *y;
  f->a_last = a;
  memmove(&f->decisions[1], &f->decisions[0],
          (RXD_DEC_HISTORY - 1) * sizeof(f->decisions[0]));
  f->decisions[0] = *y >= 0 ? RXD_HALF : -RXD_HALF;
  f->source = source;
  f->guard = guard != 0;
  f->prev_state = state;
  if (data_mode) {
    f->mse_sum += (*e / (1 << 15)) * (*e / (1 << 15));
    f->mse_count++;
  }

  *y /= 1 << 15;
  *e /= 1 << 15;
}

double mz_model_float_theta(int pair) {
  if (!pair_get(pair, "mz_model_float_theta: bad pair")) return 0.0;
  return floats[pair].theta;
}

void mz_model_float_mse_clear(int pair) {
  if (!pair_get(pair, "mz_model_float_mse_clear: bad pair")) return;
  floats[pair].mse_sum = 0.0;
  floats[pair].mse_count = 0;
}

double mz_model_float_mse(int pair, int *count) {
  float_model *f;

  *count = 0;
  if (!pair_get(pair, "mz_model_float_mse: bad pair")) return 0.0;
  f = &floats[pair];
  *count = f->mse_count;
  return f->mse_count ? f->mse_sum / f->mse_count : 0.0;
}
