/* Musanze-EC echo canceller, step control and receiver front end model */

/*
 * This file is included by mz_model.c and is not compiled on its own, so
 * that the simulator still takes a single model source. It uses the pair
 * array, pair_get and model_error of the transmit model.
 */

#define EC_LANES 16
#define EC_MIN_LANES 1
#define EC_ROWS_PER_PHASE 24
#define EC_PHASES 2
#define EC_TAPS (EC_LANES * EC_ROWS_PER_PHASE)
#define EC_ROWS (EC_PHASES * EC_ROWS_PER_PHASE)

#define EC_COEF_BITS 26
#define EC_ACC_BITS 40
#define EC_ECHO_BITS 20
#define EC_ECHO_SHIFT 16
#define EC_UPDATE_SHIFT 18
#define EC_X_BITS 12
#define EC_XF_BITS 16

#define EC_LANE_BITS 54
#define EC_X_POS 26
#define EC_XF_POS 38
#define EC_ROW_BITS (EC_LANES * EC_LANE_BITS)
#define EC_MACRO_BITS 32
#define EC_MACROS ((EC_ROW_BITS + EC_MACRO_BITS - 1) / EC_MACRO_BITS)

#define FFE_TAPS 32
#define FFE_BITS 24
#define XF_TAPS (FFE_TAPS / 2)
#define XF_SHIFT 18

#define RES_BITS 20
#define ERR_BITS 16
#define ERR_SHIFT 3
#define DELTA_BITS 24
#define DELTA_SHIFT 20

#define DC_SAMPLE_SHIFT 16
#define DG_SHIFT 10
#define MIN_DC_SHIFT 8
#define MAX_DC_SHIFT 24
#define RX_GAIN_MAX 0xFFFF

#define POWER_SCALE 9
#define DIVISOR_SHIFT 8
#define MIN_LEAK 6
#define MAX_LEAK 8
#define MU_MAX 0xFFFF
#define EPS_MAX 0xFFFF
#define GEARS 4
#define GEAR_LENS (GEARS - 1)
#define GEAR_LEN_MAX ((1 << 20) - 1)
#define GAIN_BITS 28

#define SEED_ENTRIES 64
#define SEED_INDEX_POS 17
#define MANT_POS 23
#define T1_ONE 26
#define Y1_SHIFT 17
#define T2_SHIFT 11
#define T2_ONE 31
#define Y2_SHIFT 28
#define G_SCALE 11
#define G_SCALE_FILTERED 2

#define TX_ON_FULL EC_TAPS

#define SOURCE_NONE 0
#define SOURCE_RESIDUAL 1
#define SOURCE_DECISION 2

#define STATUS_DECISION_BIT 2
#define STATUS_UPDATING_BIT 3
#define STATUS_TX_ON_POS 16

/* Register values in force, kept through a pair reset */
typedef struct {
  int leak_shift;
  int eps;
  int mu_track;
  int mu_gear[GEARS];
  int gear_len[GEAR_LENS];
  int freeze;
  int rx_gain;
  int dc_shift;
  int lanes;
  int decision_model;
} echo_config;

/* Saturations of the last pass, by rail */
typedef struct {
  int coef_high;
  int coef_low;
  int acc_high;
  int acc_low;
  int echo_high;
  int echo_low;
} echo_rails;

/* Canceller, step control and front end state of one pair */
typedef struct {
  /* RAM fields, indexed [phase][tap] as the rows hold them */
  int coef[EC_PHASES][EC_TAPS];
  int x_old[EC_PHASES][EC_TAPS];
  int xf_old[EC_PHASES][EC_TAPS];

  /* Coefficient writes for the next pass */
  int write_pending[EC_PHASES][EC_TAPS];
  int write_value[EC_PHASES][EC_TAPS];

  /* Equalizer taps that form z(n) and the newest 16 symbols */
  int ffe[FFE_TAPS];
  int x_recent[XF_TAPS];

  /* xf_0(n - 1), xf_1(n - 1) and xf_1(n - 2) after call n - 1 */
  int xf0_last;
  int xf1_last;
  int xf1_older;

  int64_t dc;
  int echo1_next;

  uint32_t power;
  uint32_t gain;
  int delta[EC_PHASES];
  int source;
  int tx_on;
  int guard;
  int prev_state;
  int mu_gear_used;
  int64_t gear_count;

  uint32_t symbols;

  /* Phase-1 saturation of the last unit-level pass */
  int acc_sat1_last;
  int pass_half_sat;

  /* Results of the last call */
  int res_now[EC_PHASES];
  int xf_now[EC_PHASES];
  unsigned status;
  uint32_t prod_total;
  uint32_t upd_total;
  uint32_t acc_sat_total;
  uint32_t coef_sat_total;
  echo_rails rails;
} echo_model;

static echo_config echo_configs[MAX_PAIRS];
static echo_model echoes[MAX_PAIRS];
static int seed_table[SEED_ENTRIES];

static int64_t sat_signed(int64_t value, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -((int64_t)1 << (bits - 1));

  if (value > high) return high;
  if (value < low) return low;
  return value;
}

/* Count a saturation on the rail that value crossed */
static void rail_count(int64_t value, int bits, int *high, int *low) {
  if (value > sat_signed(value, bits)) (*high)++;
  if (value < sat_signed(value, bits)) (*low)++;
}

static int64_t sext_bits(int64_t value, int bits) {
  uint64_t mask = ((uint64_t)1 << bits) - 1u;
  uint64_t sign = (uint64_t)1 << (bits - 1);
  uint64_t low = (uint64_t)value & mask;

  return (int64_t)(low ^ sign) - (int64_t)sign;
}

static int in_signed_range(int value, int bits) {
  return value >= -(1 << (bits - 1)) && value < (1 << (bits - 1));
}

/* Round to nearest of 2^17 / (129 + 2i), which never ties */
static void seed_table_build(void) {
  int i;

  for (i = 0; i < SEED_ENTRIES; i++) {
    int divisor = 2 * SEED_ENTRIES + 1 + 2 * i;
    seed_table[i] = ((1 << (SEED_INDEX_POS + 1)) / divisor + 1) / 2;
  }
}

int mz_model_nlms_seed(int index) {
  if (index < 0 || index >= SEED_ENTRIES) return -1;
  return seed_table[index];
}

uint32_t mz_model_nlms_recip(uint32_t divisor, mz_model_recip_steps *steps) {
  mz_model_recip_steps r;

  memset(&r, 0, sizeof(r));
  if (divisor == 0 || divisor >= (1u << (MANT_POS + 1))) {
    model_error("mz_model_nlms_recip: divisor not 1 to 2^24 - 1", -1,
                (int)divisor);
    if (steps) *steps = r;
    return 0;
  }

  /* Normalize */
  r.p = MANT_POS;
  while (!(divisor >> r.p)) r.p--;
  r.mn = divisor << (MANT_POS - r.p);

  /* Seed and the first Newton-Raphson step */
  r.s = (uint32_t)seed_table[(r.mn >> SEED_INDEX_POS) & (SEED_ENTRIES - 1)];
  r.t1 = (r.mn >> 8) * r.s;
  r.u1 = (1u << T1_ONE) - r.t1;
  r.y1 = (uint32_t)(((uint64_t)r.s * r.u1 + (1u << (Y1_SHIFT - 1))) >>
                    Y1_SHIFT);

  /* Second step */
  r.t2 = (uint32_t)(((uint64_t)r.mn * r.y1) >> T2_SHIFT);
  r.u2 = (1u << T2_ONE) - r.t2;
  r.y2 = (uint32_t)(((uint64_t)r.y1 * r.u2 + (1u << (Y2_SHIFT - 1))) >>
                    Y2_SHIFT);

  if (steps) *steps = r;
  return r.y2;
}

static uint32_t nlms_gain_scaled(unsigned mu, uint32_t divisor, int scale) {
  mz_model_recip_steps r;
  uint64_t scaled;
  uint64_t limit = ((uint64_t)1 << GAIN_BITS) - 1u;

  mz_model_nlms_recip(divisor, &r);
  if (r.y2 == 0) return 0;
  scaled = (uint64_t)(mu & MU_MAX) * r.y2 << scale;
  if (r.p > 0) scaled = (scaled + ((uint64_t)1 << (r.p - 1))) >> r.p;
  return (uint32_t)(scaled > limit ? limit : scaled);
}

uint32_t mz_model_nlms_gain(unsigned mu, uint32_t divisor) {
  return nlms_gain_scaled(mu, divisor, G_SCALE);
}

uint32_t mz_model_nlms_gain_filtered(unsigned mu, uint32_t divisor) {
  return nlms_gain_scaled(mu, divisor, G_SCALE_FILTERED);
}

static uint32_t nlms_leak(uint32_t power, int64_t target, int leak_shift) {
  int64_t step = mz_model_asr64(target - (int64_t)power, leak_shift);

  return (uint32_t)((int64_t)power + step);
}

uint32_t mz_model_nlms_power(uint32_t power, int x, int leak_shift) {
  return nlms_leak(power, ((int64_t)x * x) << POWER_SCALE, leak_shift);
}

uint32_t mz_model_nlms_power_filtered(uint32_t power, int xf0, int xf1,
                                      int leak_shift) {
  return nlms_leak(power, ((int64_t)xf0 * xf0 + (int64_t)xf1 * xf1) >> 1,
                   leak_shift);
}

int mz_model_ec_delta(uint32_t gain, int err) {
  int64_t product = (int64_t)gain * err;

  return (int)sat_signed(
      mz_model_asr64(product + ((int64_t)1 << (DELTA_SHIFT - 1)), DELTA_SHIFT),
      DELTA_BITS);
}

static void echo_config_reset(echo_config *c) {
  c->leak_shift = 8;
  c->eps = 16;
  c->mu_track = 683;
  c->mu_gear[0] = 43690;
  c->mu_gear[1] = 21845;
  c->mu_gear[2] = 10923;
  c->mu_gear[3] = 5461;
  c->gear_len[0] = 4096;
  c->gear_len[1] = 4096;
  c->gear_len[2] = 8192;
  c->freeze = 0;
  c->rx_gain = 0x2000;
  c->dc_shift = 16;
  c->lanes = EC_LANES;
  c->decision_model = 0;
}

static void echo_pair_clear(int pair) {
  memset(&echoes[pair], 0, sizeof(echoes[pair]));
  echoes[pair].prev_state = STATE_IDLE;
}

static void echo_init(void) {
  int i;

  seed_table_build();
  for (i = 0; i < MAX_PAIRS; i++) {
    echo_config_reset(&echo_configs[i]);
    echo_pair_clear(i);
  }
}

static int error_source(int state) {
  switch (state) {
    case STATE_ECHO_TRAIN:
      return SOURCE_RESIDUAL;
    case STATE_DUPLEX_TRAIN:
    case STATE_DFE_EXPORT:
    case STATE_SWITCHOVER:
    case STATE_DATA:
      return SOURCE_DECISION;
    default:
      return SOURCE_NONE;
  }
}

static int gear_of(const echo_config *c, int64_t count) {
  int64_t end = 0;
  int gear;

  for (gear = 0; gear < GEAR_LENS; gear++) {
    end += c->gear_len[gear];
    if (count < end) return gear;
  }
  return GEARS - 1;
}

/* Take one drained sample through DC removal and gain */
static int front_end(echo_model *m, const echo_config *c, int sample,
                     int started) {
  int64_t s = started ? sample : 0;
  int64_t dc_now = mz_model_asr64(m->dc + (1 << (DC_SAMPLE_SHIFT - 1)),
                                  DC_SAMPLE_SHIFT);
  int64_t w = sat_signed(s - dc_now, SAMPLE_BITS);

  if (started) {
    m->dc += mz_model_asr64((s << DC_SAMPLE_SHIFT) - m->dc, c->dc_shift);
  }
  return (int)sat_signed(
      mz_model_asr64(w * c->rx_gain + (1 << (DG_SHIFT - 1)), DG_SHIFT),
      RES_BITS);
}

/*
 * One half of pass n on rows of the given lane count: filter with the
 * coefficients as read, then write back the updated coefficients and the
 * shifted delay lines.
 */
static int echo_half(echo_model *m, int lanes, int q, int x_new, int xf_new,
                     int updating, int source, int delta, int *acc_saturated,
                     int *updates, int *coef_saturated) {
  int64_t lane_acc[EC_LANES];
  int shifted_x[EC_TAPS];
  int shifted_xf[EC_TAPS];
  int taps = lanes * EC_ROWS_PER_PHASE;
  int64_t sum = 0;
  int64_t echo;
  int row;
  int lane;
  int k;

  /* Shift the delay lines by one tap */
  shifted_x[0] = x_new;
  shifted_xf[0] = xf_new;
  for (k = 1; k < taps; k++) {
    shifted_x[k] = m->x_old[q][k - 1];
    shifted_xf[k] = m->xf_old[q][k - 1];
  }

  /* Accumulate row by row, saturating each lane */
  *acc_saturated = 0;
  for (row = 0; row < EC_ROWS_PER_PHASE; row++) {
    for (lane = 0; lane < lanes; lane++) {
      int64_t product;
      int64_t next;

      k = lanes * row + lane;
      product = (int64_t)m->coef[q][k] * shifted_x[k];
      if (row == 0) {
        lane_acc[lane] = product;
        continue;
      }
      next = sat_signed(lane_acc[lane] + product, EC_ACC_BITS);
      if (next != lane_acc[lane] + product) *acc_saturated = 1;
      rail_count(lane_acc[lane] + product, EC_ACC_BITS, &m->rails.acc_high,
                 &m->rails.acc_low);
      lane_acc[lane] = next;
    }
  }

  /* Reduce exactly, then round and saturate */
  for (lane = 0; lane < lanes; lane++) sum += lane_acc[lane];
  echo = mz_model_asr64(sum + ((int64_t)1 << (EC_ECHO_SHIFT - 1)),
                        EC_ECHO_SHIFT);
  if (sat_signed(echo, EC_ECHO_BITS) != echo) *acc_saturated = 1;
  rail_count(echo, EC_ECHO_BITS, &m->rails.echo_high, &m->rails.echo_low);
  echo = sat_signed(echo, EC_ECHO_BITS);

  /* Update and write back */
  for (k = 0; k < taps; k++) {
    int coef = m->coef[q][k];

    if (m->write_pending[q][k]) {
      coef = m->write_value[q][k];
      m->write_pending[q][k] = 0;
    } else if (updating) {
      int operand = source == SOURCE_RESIDUAL ? m->x_old[q][k]
                                              : shifted_xf[k];
      int64_t step = mz_model_asr64(
          (int64_t)delta * operand + ((int64_t)1 << (EC_UPDATE_SHIFT - 1)),
          EC_UPDATE_SHIFT);
      int64_t sum_coef = (int64_t)coef + step;

      coef = (int)sat_signed(sum_coef, EC_COEF_BITS);
      if (coef != sum_coef) (*coef_saturated)++;
      rail_count(sum_coef, EC_COEF_BITS, &m->rails.coef_high,
                 &m->rails.coef_low);
      (*updates)++;
    }
    m->coef[q][k] = coef;
    m->x_old[q][k] = shifted_x[k];
    m->xf_old[q][k] = shifted_xf[k];
  }
  return (int)echo;
}

/*
 * Pass n, both halves. Both take x(n), phase 0 takes xf_0(n - 1) and phase
 * 1 takes xf_1(n - 2). Each half saturation goes to half_sat[q].
 */
static void echo_pass(echo_model *m, int lanes, int x, int xf0, int xf1,
                      int updating, int source, const int delta[EC_PHASES],
                      int echo[EC_PHASES], int half_sat[EC_PHASES],
                      int *updates, int *coef_saturated) {
  memset(&m->rails, 0, sizeof(m->rails));
  *updates = 0;
  *coef_saturated = 0;
  echo[0] = echo_half(m, lanes, 0, x, xf0, updating, source, delta[0],
                      &half_sat[0], updates, coef_saturated);
  echo[1] = echo_half(m, lanes, 1, x, xf1, updating, source, delta[1],
                      &half_sat[1], updates, coef_saturated);
}

/* xf_q(n) from the equalizer taps and the newest 16 symbols */
static int filtered_symbol(const echo_model *m, int q) {
  int64_t sum = 0;
  int i;

  for (i = 0; i < XF_TAPS; i++) {
    sum += (int64_t)m->ffe[2 * i + q] * m->x_recent[i];
  }
  return (int)sat_signed(
      mz_model_asr64(sum + ((int64_t)1 << (XF_SHIFT - 1)), XF_SHIFT),
      EC_XF_BITS);
}

/* Decision deltas and filtered symbols of symbol n, once e(n) is known */
static void echo_decision(echo_model *m, int e) {
  if (m->source == SOURCE_DECISION) {
    m->delta[0] = mz_model_ec_delta(m->gain, e * (1 << ERR_SHIFT));
    m->delta[1] = m->delta[0];
  }

  m->xf_now[0] = filtered_symbol(m, 0);
  m->xf_now[1] = filtered_symbol(m, 1);
  m->xf0_last = m->xf_now[0];
  m->xf1_older = m->xf1_last;
  m->xf1_last = m->xf_now[1];
}

void mz_model_rx_symbol(int pair, int state, int d1, int d0, int adc_started,
                        int e, int guard, int snap_ec, int *echo0,
                        int *echo1, int *res0, int *res1, int *dg0, int *dg1,
                        int *delta0, int *delta1, int *g, int *p,
                        int *products, int *updates, int *acc_sat,
                        int *coef_sat) {
  pair_model *tx = pair_get(pair, "mz_model_rx_symbol: bad pair");
  echo_model *m;
  const echo_config *c;
  int x;
  int on;
  int updating;
  int source;
  int mu;
  int mu_gear = 0;
  int gear_entry;
  int echo[EC_PHASES];
  int sat[EC_PHASES];
  int pass_products;
  int dg_1;
  int dg_0;
  int r_1;
  int r_0;
  int half_sat;
  int upd;
  int coef_sats;
  uint32_t divisor;

  *echo0 = *echo1 = *res0 = *res1 = *dg0 = *dg1 = 0;
  *delta0 = *delta1 = *g = *p = 0;
  *products = *updates = *acc_sat = *coef_sat = 0;
  if (!tx) return;
  m = &echoes[pair];
  c = &echo_configs[pair];

  /* Check the arguments and the call order */
  if (state < STATE_IDLE || state > STATE_FAIL) {
    model_error("mz_model_rx_symbol: state not 0 to 8", pair, state);
    state = STATE_IDLE;
  }
  if (!in_signed_range(d1, SAMPLE_BITS) || !in_signed_range(d0, SAMPLE_BITS)) {
    model_error("mz_model_rx_symbol: sample not 16 bits", pair,
                in_signed_range(d1, SAMPLE_BITS) ? d0 : d1);
    d1 = (int)sat_signed(d1, SAMPLE_BITS);
    d0 = (int)sat_signed(d0, SAMPLE_BITS);
  }
  if (!in_signed_range(e, ERR_BITS)) {
    model_error("mz_model_rx_symbol: slicer error not 16 bits", pair, e);
    e = (int)sat_signed(e, ERR_BITS);
  }
  if (tx->symbols != m->symbols + 1u) {
    model_error("mz_model_rx_symbol: x(n) not formed once before this call",
                pair, (int)(tx->symbols - m->symbols));
  }
  m->symbols = tx->symbols;

  /* Take x(n) and the on flag from the transmit model */
  x = tx->delay_line[0];
  on = tx->last_kind != MZ_MODEL_KIND_ZERO;
  memmove(&m->x_recent[1], &m->x_recent[0],
          (XF_TAPS - 1) * sizeof(m->x_recent[0]));
  m->x_recent[0] = x;

  /* Phase 1 sample, residual_1(n) */
  dg_1 = front_end(m, c, d1, adc_started);
  r_1 = (int)sat_signed((int64_t)dg_1 - m->echo1_next, RES_BITS);

  /* Phase-1 residual delta of symbol n - 1, with g(n - 1) */
  if (m->source == SOURCE_RESIDUAL) {
    m->delta[1] = mz_model_ec_delta(m->gain, r_1);
  }

  /* Update conditions of pass n */
  updating = m->source != SOURCE_NONE && m->tx_on == TX_ON_FULL &&
             !m->guard && !c->freeze && !snap_ec;
  gear_entry = state == STATE_ECHO_TRAIN && m->prev_state != STATE_ECHO_TRAIN;
  if (gear_entry) {
    m->gear_count = 0;
  }

  /* Pass n */
  echo_pass(m, c->lanes, x, m->xf0_last, m->xf1_older, updating, m->source,
            m->delta, echo, sat, &upd, &coef_sats);
  /* The count of pass n holds its phase-0 half and the phase-1 half of pass
   * n - 1, whose estimate is rounded after the count */
  half_sat = sat[0] + m->acc_sat1_last;
  m->acc_sat1_last = sat[1];
  m->pass_half_sat = sat[0] + sat[1];
  pass_products = EC_PHASES * EC_ROWS_PER_PHASE * c->lanes;
  /* The clear wins over the pass of the entry frame */
  if (updating && !gear_entry) m->gear_count++;

  /* Phase 0 sample, residual_0(n) */
  dg_0 = front_end(m, c, d0, adc_started);
  r_0 = (int)sat_signed((int64_t)dg_0 - echo[0], RES_BITS);

  /* Step control of symbol n, on the power of the operand the update uses */
  source = error_source(state);
  m->tx_on = on ? (m->tx_on < TX_ON_FULL ? m->tx_on + 1 : TX_ON_FULL) : 0;
  if (source == SOURCE_DECISION) {
    m->power = mz_model_nlms_power_filtered(m->power, m->xf0_last,
                                            m->xf1_older, c->leak_shift);
  } else {
    m->power = mz_model_nlms_power(m->power, x, c->leak_shift);
  }
  divisor = (m->power >> DIVISOR_SHIFT) + (uint32_t)c->eps;
  if (state == STATE_ECHO_TRAIN) {
    mu_gear = gear_of(c, m->gear_count);
    mu = c->mu_gear[mu_gear];
  } else {
    mu = c->mu_track;
  }

  /* Outputs of pass n, with the deltas it used */
  *echo0 = echo[0];
  *echo1 = echo[1];
  *res0 = r_0;
  *res1 = r_1;
  *dg0 = dg_0;
  *dg1 = dg_1;
  *delta0 = m->source == SOURCE_NONE ? 0 : m->delta[0];
  *delta1 = m->source == SOURCE_NONE ? 0 : m->delta[1];
  *products = pass_products;
  *updates = upd;
  *acc_sat = half_sat;
  *coef_sat = coef_sats;
  m->status = (unsigned)m->mu_gear_used |
              (unsigned)(m->source == SOURCE_DECISION) << STATUS_DECISION_BIT |
              (unsigned)updating << STATUS_UPDATING_BIT |
              (unsigned)m->tx_on << STATUS_TX_ON_POS;
  m->prod_total += (uint32_t)pass_products;
  m->upd_total += (uint32_t)upd;
  m->acc_sat_total += (uint32_t)half_sat;
  m->coef_sat_total += (uint32_t)coef_sats;

  /* g(n) and the residual deltas of symbol n */
  m->gain = source == SOURCE_DECISION
                ? mz_model_nlms_gain_filtered((unsigned)mu, divisor)
                : mz_model_nlms_gain((unsigned)mu, divisor);
  m->delta[0] = 0;
  m->delta[1] = 0;
  if (source == SOURCE_RESIDUAL) {
    m->delta[0] = mz_model_ec_delta(m->gain, r_0);
  }
  *g = (int)m->gain;
  *p = (int)m->power;

  /* Keep what pass n + 1 needs of symbol n */
  m->echo1_next = *echo1;
  m->source = source;
  m->guard = guard != 0;
  m->prev_state = state;
  m->mu_gear_used = mu_gear;
  m->res_now[0] = r_0;
  m->res_now[1] = r_1;

  /* Leave e(n) and the filtered symbols to the decision model if it runs */
  if (!c->decision_model) echo_decision(m, e);
}

static echo_model *echo_get(int pair, const char *caller) {
  return pair_get(pair, caller) ? &echoes[pair] : NULL;
}

static echo_config *config_get(int pair, const char *caller) {
  return pair_get(pair, caller) ? &echo_configs[pair] : NULL;
}

static int range_checked(int pair, const char *what, int value, int low,
                         int high) {
  if (value < low || value > high) {
    model_error(what, pair, value);
    return 0;
  }
  return 1;
}

void mz_model_ec_set_leak(int pair, int leak_shift) {
  echo_config *c = config_get(pair, "mz_model_ec_set_leak: bad pair");

  if (c && range_checked(pair, "mz_model_ec_set_leak: shift not 6 to 8",
                         leak_shift, MIN_LEAK, MAX_LEAK)) {
    c->leak_shift = leak_shift;
  }
}

void mz_model_ec_set_eps(int pair, int eps) {
  echo_config *c = config_get(pair, "mz_model_ec_set_eps: bad pair");

  if (c && range_checked(pair, "mz_model_ec_set_eps: eps not 1 to 65535",
                         eps, 1, EPS_MAX)) {
    c->eps = eps;
  }
}

void mz_model_ec_set_mu_track(int pair, int mu) {
  echo_config *c = config_get(pair, "mz_model_ec_set_mu_track: bad pair");

  if (c && range_checked(pair, "mz_model_ec_set_mu_track: mu not 16 bits",
                         mu, 0, MU_MAX)) {
    c->mu_track = mu;
  }
}

void mz_model_ec_set_mu_gear(int pair, int gear, int mu) {
  echo_config *c = config_get(pair, "mz_model_ec_set_mu_gear: bad pair");

  if (!c) return;
  if (range_checked(pair, "mz_model_ec_set_mu_gear: gear not 0 to 3", gear, 0,
                    GEARS - 1) &&
      range_checked(pair, "mz_model_ec_set_mu_gear: mu not 16 bits", mu, 0,
                    MU_MAX)) {
    c->mu_gear[gear] = mu;
  }
}

void mz_model_ec_set_gear_len(int pair, int gear, int length) {
  echo_config *c = config_get(pair, "mz_model_ec_set_gear_len: bad pair");

  if (!c) return;
  if (range_checked(pair, "mz_model_ec_set_gear_len: gear not 0 to 2", gear,
                    0, GEAR_LENS - 1) &&
      range_checked(pair, "mz_model_ec_set_gear_len: length not 20 bits",
                    length, 0, GEAR_LEN_MAX)) {
    c->gear_len[gear] = length;
  }
}

void mz_model_ec_set_freeze(int pair, int freeze) {
  echo_config *c = config_get(pair, "mz_model_ec_set_freeze: bad pair");

  if (c && range_checked(pair, "mz_model_ec_set_freeze: not 0 or 1", freeze,
                         0, 1)) {
    c->freeze = freeze;
  }
}

void mz_model_rx_set_gain(int pair, int gain) {
  echo_config *c = config_get(pair, "mz_model_rx_set_gain: bad pair");

  if (c && range_checked(pair, "mz_model_rx_set_gain: gain not 16 bits", gain,
                         0, RX_GAIN_MAX)) {
    c->rx_gain = gain;
  }
}

void mz_model_rx_set_dc_shift(int pair, int shift) {
  echo_config *c = config_get(pair, "mz_model_rx_set_dc_shift: bad pair");

  if (c && range_checked(pair, "mz_model_rx_set_dc_shift: shift not 8 to 24",
                         shift, MIN_DC_SHIFT, MAX_DC_SHIFT)) {
    c->dc_shift = shift;
  }
}

void mz_model_ec_set_ffe(int pair, int tap, int value) {
  echo_model *m = echo_get(pair, "mz_model_ec_set_ffe: bad pair");

  if (!m) return;
  if (range_checked(pair, "mz_model_ec_set_ffe: tap not 0 to 31", tap, 0,
                    FFE_TAPS - 1) &&
      range_checked(pair, "mz_model_ec_set_ffe: value not 24 bits", value,
                    -(1 << (FFE_BITS - 1)), (1 << (FFE_BITS - 1)) - 1)) {
    m->ffe[tap] = value;
  }
}

static int tap_checked(int pair, const char *what, int phase, int tap) {
  int taps = echo_configs[pair].lanes * EC_ROWS_PER_PHASE;

  if (phase < 0 || phase >= EC_PHASES || tap < 0 || tap >= taps) {
    model_error(what, pair, phase < 0 || phase >= EC_PHASES ? phase : tap);
    return 0;
  }
  return 1;
}

int mz_model_ec_read(int pair, int phase, int tap) {
  echo_model *m = echo_get(pair, "mz_model_ec_read: bad pair");

  if (!m || !tap_checked(pair, "mz_model_ec_read: phase or tap out of range",
                         phase, tap)) {
    return 0;
  }
  return m->coef[phase][tap];
}

void mz_model_ec_write(int pair, int phase, int tap, int value) {
  echo_model *m = echo_get(pair, "mz_model_ec_write: bad pair");

  if (!m || !tap_checked(pair, "mz_model_ec_write: phase or tap out of range",
                         phase, tap)) {
    return;
  }
  m->write_pending[phase][tap] = 1;
  m->write_value[phase][tap] = (int)sext_bits(value, EC_COEF_BITS);
}

/* Place a field into a row of 32-bit words */
static void row_put(uint32_t *words, int pos, int width, uint32_t value) {
  int bit;

  for (bit = 0; bit < width; bit++) {
    int at = pos + bit;
    if ((value >> bit) & 1u) {
      words[at / EC_MACRO_BITS] |= 1u << (at % EC_MACRO_BITS);
    }
  }
}

int mz_model_ec_ram_word(int pair, int macro, int row) {
  echo_model *m = echo_get(pair, "mz_model_ec_ram_word: bad pair");
  uint32_t words[EC_MACROS];
  int lanes;
  int macros;
  int q;
  int lane;

  if (!m) return 0;
  lanes = echo_configs[pair].lanes;
  macros = (lanes * EC_LANE_BITS + EC_MACRO_BITS - 1) / EC_MACRO_BITS;
  if (macro < 0 || macro >= macros || row < 0 || row >= EC_ROWS) {
    model_error("mz_model_ec_ram_word: macro or row out of range", pair,
                macro < 0 || macro >= macros ? macro : row);
    return 0;
  }
  memset(words, 0, sizeof(words));
  q = row / EC_ROWS_PER_PHASE;
  for (lane = 0; lane < lanes; lane++) {
    int k = lanes * (row % EC_ROWS_PER_PHASE) + lane;
    int base = EC_LANE_BITS * lane;
    row_put(words, base, EC_COEF_BITS, (uint32_t)m->coef[q][k]);
    row_put(words, base + EC_X_POS, EC_X_BITS, (uint32_t)m->x_old[q][k]);
    row_put(words, base + EC_XF_POS, EC_XF_BITS, (uint32_t)m->xf_old[q][k]);
  }
  return (int)words[macro];
}

int mz_model_ec_xf(int pair, int phase) {
  echo_model *m = echo_get(pair, "mz_model_ec_xf: bad pair");

  if (!m) return 0;
  if (phase < 0 || phase >= EC_PHASES) {
    model_error("mz_model_ec_xf: phase not 0 or 1", pair, phase);
    return 0;
  }
  return m->xf_now[phase];
}

int mz_model_ec_status(int pair) {
  echo_model *m = echo_get(pair, "mz_model_ec_status: bad pair");
  return m ? (int)m->status : 0;
}

void mz_model_ec_totals(int pair, int *prod_total, int *upd_total,
                        int *acc_sat_total, int *coef_sat_total) {
  echo_model *m = echo_get(pair, "mz_model_ec_totals: bad pair");

  *prod_total = m ? (int)m->prod_total : 0;
  *upd_total = m ? (int)m->upd_total : 0;
  *acc_sat_total = m ? (int)m->acc_sat_total : 0;
  *coef_sat_total = m ? (int)m->coef_sat_total : 0;
}

void mz_model_ec_clear_counters(int pair) {
  echo_model *m = echo_get(pair, "mz_model_ec_clear_counters: bad pair");

  if (!m) return;
  m->prod_total = 0;
  m->upd_total = 0;
  m->acc_sat_total = 0;
  m->coef_sat_total = 0;
}

void mz_model_ec_unit_config(int pair, int lanes) {
  echo_config *c = config_get(pair, "mz_model_ec_unit_config: bad pair");

  if (c && range_checked(pair, "mz_model_ec_unit_config: lanes not 1 to 16",
                         lanes, EC_MIN_LANES, EC_LANES)) {
    c->lanes = lanes;
    echo_pair_clear(pair);
  }
}

void mz_model_ec_unit_pass(int pair, int x, int xf0, int xf1, int delta0,
                           int delta1, int update, int decision, int snap,
                           int clearing, int *echo0, int *echo1,
                           int *products, int *updates, int *acc_sat,
                           int *coef_sat) {
  echo_model *m = echo_get(pair, "mz_model_ec_unit_pass: bad pair");
  int lanes;
  int delta[EC_PHASES];
  int echo[EC_PHASES];
  int sat[EC_PHASES];
  int updating;

  *echo0 = *echo1 = *products = *updates = *acc_sat = *coef_sat = 0;
  if (!m) return;
  lanes = echo_configs[pair].lanes;

  /* Check the operands */
  if (!in_signed_range(x, EC_X_BITS)) {
    model_error("mz_model_ec_unit_pass: x not 12 bits", pair, x);
    x = (int)sat_signed(x, EC_X_BITS);
  }
  if (!in_signed_range(xf0, EC_XF_BITS) || !in_signed_range(xf1, EC_XF_BITS)) {
    model_error("mz_model_ec_unit_pass: xf not 16 bits", pair,
                in_signed_range(xf0, EC_XF_BITS) ? xf1 : xf0);
    xf0 = (int)sat_signed(xf0, EC_XF_BITS);
    xf1 = (int)sat_signed(xf1, EC_XF_BITS);
  }
  if (!in_signed_range(delta0, DELTA_BITS) ||
      !in_signed_range(delta1, DELTA_BITS)) {
    model_error("mz_model_ec_unit_pass: delta not 24 bits", pair,
                in_signed_range(delta0, DELTA_BITS) ? delta1 : delta0);
    delta0 = (int)sat_signed(delta0, DELTA_BITS);
    delta1 = (int)sat_signed(delta1, DELTA_BITS);
  }

  /* The clearing pass leaves every field zero and counts nothing */
  if (clearing) {
    echo_pair_clear(pair);
    return;
  }

  updating = update && !snap;
  delta[0] = delta0;
  delta[1] = delta1;
  echo_pass(m, lanes, x, xf0, xf1, updating,
            decision ? SOURCE_DECISION : SOURCE_RESIDUAL, delta, echo, sat,
            updates, coef_sat);
  *echo0 = echo[0];
  *echo1 = echo[1];
  *products = EC_PHASES * EC_ROWS_PER_PHASE * lanes;

  /* The phase-1 estimate is rounded in the next frame, so it is counted
     with the phase-0 half of the next pass */
  *acc_sat = sat[0] + m->acc_sat1_last;
  m->acc_sat1_last = sat[1];
}

void mz_model_ec_unit_rails(int pair, int *coef_high, int *coef_low,
                            int *acc_high, int *acc_low, int *echo_high,
                            int *echo_low) {
  echo_model *m = echo_get(pair, "mz_model_ec_unit_rails: bad pair");

  *coef_high = m ? m->rails.coef_high : 0;
  *coef_low = m ? m->rails.coef_low : 0;
  *acc_high = m ? m->rails.acc_high : 0;
  *acc_low = m ? m->rails.acc_low : 0;
  *echo_high = m ? m->rails.echo_high : 0;
  *echo_low = m ? m->rails.echo_low : 0;
}

/* Saturated halves of the last pass run by mz_model_rx_symbol, both phases */
int mz_model_ec_pass_half_sat(int pair) {
  echo_model *m = echo_get(pair, "mz_model_ec_pass_half_sat: bad pair");
  return m ? m->pass_half_sat : 0;
}
