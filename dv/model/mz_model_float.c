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

  /* Timing loop, reported only */
  detector = (f->a_last * *y - a * f->y_last) / (1 << RXD_DETECTOR_SHIFT);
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
  f->decisions[0] = a;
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
