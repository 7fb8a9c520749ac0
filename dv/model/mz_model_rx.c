/* Musanze-EC equalizer, timing loop and decision unit model */

/*
 * Included by mz_model.c after the echo and trellis decoder models, so that
 * the simulator still takes a single model source.
 */

#define RXD_HISTORY (XF_TAPS)
#define RXD_DEC_HISTORY (PRE_TAPS + 1)
#define RXD_Y_BITS 20
#define RXD_FFE_SHIFT 21
#define RXD_FFE_STEP_SHIFT 15
#define RXD_DFE_BITS 24
#define RXD_DFE_STEP_SCALE 5
#define RXD_S_SHIFT 7
#define RXD_HALF 0x4000
#define RXD_H_SHIFT 14
#define RXD_DETECTOR_SHIFT 17
#define RXD_DETECTOR_BITS 16
#define RXD_INTEG_BITS 32
#define RXD_EXPORT_SHIFT 8

#define RXD_MIN_FFE_MU 2
#define RXD_MAX_FFE_MU 24
#define RXD_MIN_DFE_MU 6
#define RXD_MAX_DFE_MU 20
#define RXD_MAX_LOOP_GAIN 16

#define RXD_TRAIN_TAP_MASTER 14
#define RXD_TRAIN_TAP_SLAVE 11

#define RXD_FRAME_BODY (HEADER_LEN + COEF_FIELD_LEN + CRC_LEN)
#define RXD_MARKER_ONES 112
#define RXD_HEADER_RATE_MASK 0x7u
#define RXD_HEADER_ACK_MASK 0x1u

#define RXD_EVENT_GOOD 0x1
#define RXD_EVENT_BAD 0x2
#define RXD_EVENT_RATE 0x4

#define RXD_STATUS_HOLD_FAR 0
#define RXD_STATUS_FAR_ACK 1
#define RXD_STATUS_FAR_MARKER 2
#define RXD_STATUS_LOCKED 4
#define RXD_STATUS_DEFRAMER 5
#define RXD_STATUS_FAR_BITS 8

enum deframer_state { DEFRAMER_SEARCH, DEFRAMER_RECEIVE, DEFRAMER_POSITION };

/* Receiver registers in force, kept through a pair reset */
typedef struct {
  int ref_tap;
  int ref_value;
  int ffe_mu;
  int dfe_mu;
  int kp;
  int ki;
  int i_en;
  int reference;
} rxd_config;

typedef struct {
  /* Stored taps; the reference tap is replaced when used */
  int ffe[FFE_TAPS];
  int dfe[PRE_TAPS];

  /* r_0(n - i), r_1(n - i) and a(n - 1 - i) after call n */
  int res0[RXD_HISTORY];
  int res1[RXD_HISTORY];
  int decisions[RXD_DEC_HISTORY];

  /* Symbol n - 1 and the updates it asks for */
  int prev_state;
  int y_last;
  int a_last;
  int e_last;
  int dfe_mu_last;
  int ffe_adapt;
  int dfe_adapt;
  int rx_data;

  /* Timing loop */
  uint32_t theta;
  int32_t integ;
  int detector;

  /* Training descrambler, s(n - 1) in bit 0 */
  uint32_t descrambler;

  /* Deframer */
  enum deframer_state deframer;
  uint32_t window;
  int count;
  unsigned header;
  unsigned crc;
  unsigned crc_received;
  unsigned coef;
  int ones;
  int hold_far;
  int far_ack;
  int far_marker;
  int locked;
  int far_bits;

  /* Data mode */
  uint32_t data_index;
  int beat_pending;
  int beat_next;
  int beat_next_bits;

  /* Results of the last call */
  int64_t index_now;
  int beat_valid;
  int beat;
  int beat_bits;
  int growth_valid;
  int growth;
  int pre_wr_valid;
  int pre_wr_tap;
  int pre_wr_value;
  int events;

  uint32_t symbols;
} rxd_model;

static rxd_config rxd_configs[MAX_PAIRS];
static rxd_model rxds[MAX_PAIRS];

static void rxd_config_reset(rxd_config *c) {
  c->ref_tap = 10;
  c->ref_value = 0x040000;
  c->ffe_mu = 10;
  c->dfe_mu = 10;
  c->kp = 12;
  c->ki = 4;
  c->i_en = 1;
  c->reference = 1;
}

static void rxd_clear(int pair) {
  memset(&rxds[pair], 0, sizeof(rxds[pair]));
  rxds[pair].prev_state = STATE_IDLE;
  rxds[pair].deframer = DEFRAMER_SEARCH;
  rxds[pair].symbols = echoes[pair].symbols;
}

static void rxd_init(void) {
  int i;

  for (i = 0; i < MAX_PAIRS; i++) {
    rxd_config_reset(&rxd_configs[i]);
    rxd_clear(i);
  }
}

static int rxd_tap_value(const rxd_model *r, const rxd_config *c, int tap) {
  return tap == c->ref_tap ? c->ref_value : r->ffe[tap];
}

/* Equalizer input u_j(n) from the residual histories */
static int rxd_input(const rxd_model *r, int tap) {
  return (tap & 1) ? r->res1[tap >> 1] : r->res0[tap >> 1];
}

/* Sign of a past decision as the feedback sum and update use it */
static int rxd_sigma(int decision) { return decision == RXD_HALF ? 1 : -1; }

static int rxd_state_adapts_ffe(int state) {
  return state == STATE_FAR_TRAIN || state == STATE_DUPLEX_TRAIN ||
         state == STATE_DFE_EXPORT || state == STATE_SWITCHOVER ||
         state == STATE_DATA;
}

static int rxd_state_adapts_dfe(int state) {
  return state == STATE_FAR_TRAIN || state == STATE_DUPLEX_TRAIN;
}

static int rxd_state_clears_timing(int state) {
  return state == STATE_IDLE || state == STATE_SILENCE || state == STATE_FAIL;
}

/* Equalizer LMS with e(n - 1) and u(n - 1) */
static void rxd_ffe_update(rxd_model *r, const rxd_config *c) {
  int shift = RXD_FFE_STEP_SHIFT + c->ffe_mu;
  int j;

  for (j = 0; j < FFE_TAPS; j++) {
    int64_t step;

    if (j == c->ref_tap) continue;
    step = mz_model_asr64(
        (int64_t)r->e_last * rxd_input(r, j) + ((int64_t)1 << (shift - 1)),
        shift);
    r->ffe[j] = (int)sat_signed((int64_t)r->ffe[j] - step, FFE_BITS);
  }
}

/* Sign LMS of the feedback taps with e(n - 1) and a(n - 1 - k), and the
   mu_b in force in frame n - 1, the frame of e(n - 1) */
static void rxd_dfe_update(rxd_model *r) {
  int64_t step = mz_model_asr64(
      (int64_t)r->e_last * (1 << RXD_DFE_STEP_SCALE) +
          ((int64_t)1 << (r->dfe_mu_last - 1)),
      r->dfe_mu_last);
  int k;

  for (k = 1; k <= PRE_TAPS; k++) {
    r->dfe[k - 1] = (int)sat_signed(
        (int64_t)r->dfe[k - 1] + rxd_sigma(r->decisions[k]) * step,
        RXD_DFE_BITS);
  }
}

static int rxd_equalize(const rxd_model *r, const rxd_config *c) {
  int64_t sum = 0;
  int j;

  for (j = 0; j < FFE_TAPS; j++) {
    sum += (int64_t)rxd_tap_value(r, c, j) * rxd_input(r, j);
  }
  return (int)sat_signed(
      mz_model_asr64(sum + ((int64_t)1 << (RXD_FFE_SHIFT - 1)), RXD_FFE_SHIFT),
      RXD_Y_BITS);
}

/* Feedback sum S(n), LSB 2^-22, from a(n - k) in decisions[k - 1] */
static int64_t rxd_feedback(const rxd_model *r) {
  int64_t sum = 0;
  int k;

  for (k = 1; k <= PRE_TAPS; k++) {
    sum += rxd_sigma(r->decisions[k - 1]) * (int64_t)r->dfe[k - 1];
  }
  return sum;
}

/* Nearest odd multiple of h = 2^(14 - b) */
static int rxd_tentative(int y, int bits) {
  int shift = RXD_H_SHIFT - bits + 1;
  int64_t two_h = (int64_t)1 << shift;

  return (int)(mz_model_asr64(y, shift) * two_h + two_h / 2);
}

int mz_model_rx_tentative(int y, int bits) { return rxd_tentative(y, bits); }

int mz_model_rx_detector(int a_prev, int y, int a, int y_prev) {
  int64_t cross = (int64_t)a_prev * y - (int64_t)a * y_prev;

  return (int)sat_signed(
      mz_model_asr64(cross + ((int64_t)1 << (RXD_DETECTOR_SHIFT - 1)),
                     RXD_DETECTOR_SHIFT),
      RXD_DETECTOR_BITS);
}

static void rxd_timing(rxd_model *r, const rxd_config *c, int state, int guard,
                       int y, int a) {
  int64_t integ;

  r->detector = mz_model_rx_detector(r->a_last, y, a, r->y_last);

  if (rxd_state_clears_timing(state)) {
    r->theta = 0;
    r->integ = 0;
    return;
  }
  if (state == STATE_ECHO_TRAIN || guard) return;

  integ = c->i_en && c->reference
              ? sat_signed((int64_t)r->integ +
                               (int64_t)r->detector * ((int64_t)1 << c->ki),
                           RXD_INTEG_BITS)
              : 0;
  r->integ = (int32_t)integ;
  r->theta += (uint32_t)((int64_t)r->detector * ((int64_t)1 << c->kp)) +
              (uint32_t)r->integ;
}

/* Start the deframer in SEARCH with every flag clear */
static void rxd_deframer_start(rxd_model *r) {
  r->deframer = DEFRAMER_SEARCH;
  r->count = 0;
  r->hold_far = 0;
  r->far_ack = 0;
  r->far_marker = 0;
  r->locked = 0;
  r->far_bits = 0;
}

static void rxd_receive_start(rxd_model *r) {
  r->deframer = DEFRAMER_RECEIVE;
  r->count = 0;
  r->header = 0;
  r->crc = CRC_INIT;
  r->crc_received = 0;
  r->coef = 0;
}

/* Last bit of a frame's CRC */
static void rxd_frame_end(rxd_model *r) {
  unsigned rate = (r->header >> HEADER_BITS_SHIFT) & RXD_HEADER_RATE_MASK;
  int good = r->crc == r->crc_received && rate >= MIN_TX_BITS &&
             rate <= MAX_TX_BITS;

  if (good) {
    r->events |= RXD_EVENT_GOOD;
    if (!r->hold_far) {
      r->hold_far = 1;
      r->locked = 1;
      r->far_bits = (int)rate;
      r->events |= RXD_EVENT_RATE;
    }
    if ((r->header >> HEADER_ACK_SHIFT) & RXD_HEADER_ACK_MASK) r->far_ack = 1;
  } else {
    r->events |= RXD_EVENT_BAD;
  }
  r->deframer = DEFRAMER_POSITION;
  r->count = 0;
  r->ones = 0;
}

static void rxd_deframe(rxd_model *r, unsigned bit) {
  switch (r->deframer) {
    case DEFRAMER_SEARCH:
      if (r->window == SYNC_WORD) rxd_receive_start(r);
      break;

    case DEFRAMER_RECEIVE:
      if (r->count < HEADER_LEN) {
        r->header = (r->header << 1) | bit;
        r->crc = mz_model_crc16_bit(r->crc, bit);
      } else if (r->count < HEADER_LEN + COEF_FIELD_LEN) {
        int offset = r->count - HEADER_LEN;

        r->coef = ((r->coef << 1) | bit) & 0xFFFFu;
        r->crc = mz_model_crc16_bit(r->crc, bit);
        if (offset % COEF_BITS == COEF_BITS - 1 && !r->hold_far) {
          r->pre_wr_valid = 1;
          r->pre_wr_tap = offset / COEF_BITS + 1;
          r->pre_wr_value = mz_model_sext16(r->coef);
        }
      } else {
        r->crc_received = ((r->crc_received << 1) | bit) & 0xFFFFu;
      }
      r->count++;
      if (r->count == RXD_FRAME_BODY) rxd_frame_end(r);
      break;

    case DEFRAMER_POSITION:
      /* Bits 0 to 127 from a position decide sync or marker; a locked
         deframer then skips to the next position */
      if (r->count < MARKER_LEN) r->ones += (int)bit;
      r->count++;
      if (r->count == SYNC_LEN && r->window == SYNC_WORD) {
        rxd_receive_start(r);
      } else if (r->count == MARKER_LEN) {
        if (r->ones >= RXD_MARKER_ONES) {
          r->far_marker = 1;
        } else if (!r->locked) {
          r->deframer = DEFRAMER_SEARCH;
        }
      } else if (r->count == FRAME_LEN) {
        r->count = 0;
        r->ones = 0;
      }
      break;
  }
}

/* Training descrambler and deframer on the decision of symbol n */
static void rxd_export_bit(rxd_model *r, int pair, int state, int a) {
  int far_master = pairs[pair].role == ROLE_SLAVE;
  int tap = far_master ? RXD_TRAIN_TAP_MASTER : RXD_TRAIN_TAP_SLAVE;
  unsigned s = a == RXD_HALF;
  unsigned bit = s ^ history_bit(r->descrambler, tap) ^
                 history_bit(r->descrambler, TRAIN_BITS);

  r->descrambler = ((r->descrambler << 1) | s) & TRAIN_MASK;

  /* Only the bits that the deframer takes enter the sync window */
  if (r->rx_data || r->far_marker) return;
  if (state != STATE_DFE_EXPORT && state != STATE_SWITCHOVER) return;
  r->window = (r->window << 1) | bit;
  rxd_deframe(r, bit);
}

/* Slice, decode and release the beat of symbol n in data mode */
static void rxd_data_symbol(rxd_model *r, int pair, int y, int bits,
                            int first) {
  int valid;
  int beat;
  int beat_bits;
  int growth;

  if (first) r->data_index = 0;
  r->index_now = r->data_index;
  mz_model_vit_symbol(pair, y, bits, first, pairs[pair].role == ROLE_SLAVE,
                      &valid, &beat, &beat_bits, &growth);
  r->growth_valid = 1;
  r->growth = growth;
  r->beat_pending = valid;
  r->beat_next = beat;
  r->beat_next_bits = beat_bits;
  r->data_index++;
}

void mz_model_rxd_enable(int pair, int enable) {
  if (!pair_get(pair, "mz_model_rxd_enable: bad pair")) return;
  echo_configs[pair].decision_model = enable != 0;
  rxd_clear(pair);
}

void mz_model_rxd_symbol(int pair, int ffe_on, int snap_ffe, int snap_dfe,
                         int rx_bits, int *z, int *y, int *a, int *e,
                         int *xf0, int *xf1, int *theta, int *integ,
                         int *rx_data) {
  rxd_model *r;
  const rxd_config *c;
  echo_model *m;
  int state;
  int guard;
  int data_mode;
  int i;

  *z = *y = *a = *e = *xf0 = *xf1 = *theta = *integ = *rx_data = 0;
  if (!pair_get(pair, "mz_model_rxd_symbol: bad pair")) return;
  r = &rxds[pair];
  c = &rxd_configs[pair];
  m = &echoes[pair];

  /* Check the enable and the call order */
  if (!echo_configs[pair].decision_model) {
    model_error("mz_model_rxd_symbol: decision model not enabled", pair, 0);
    return;
  }
  if (m->symbols != r->symbols + 1u) {
    model_error("mz_model_rxd_symbol: not one receive call before this call",
                pair, (int)(m->symbols - r->symbols));
  }
  r->symbols = m->symbols;
  if (rx_bits < MIN_TX_BITS || rx_bits > MAX_TX_BITS) {
    model_error("mz_model_rxd_symbol: rx_bits not 3 to 6", pair, rx_bits);
    rx_bits = rx_bits < MIN_TX_BITS ? MIN_TX_BITS : MAX_TX_BITS;
  }
  state = m->prev_state;
  guard = m->guard;
  r->beat_valid = 0;
  r->growth_valid = 0;
  r->pre_wr_valid = 0;
  r->events = 0;
  r->index_now = -1;

  /* Updates with e(n - 1), written in slots 0 to 10 of frame n */
  if (r->ffe_adapt && !snap_ffe) rxd_ffe_update(r, c);
  if (r->dfe_adapt && !snap_dfe) rxd_dfe_update(r);

  /* Shift in residual_0(n) and residual_1(n) */
  memmove(&r->res0[1], &r->res0[0], (RXD_HISTORY - 1) * sizeof(r->res0[0]));
  memmove(&r->res1[1], &r->res1[0], (RXD_HISTORY - 1) * sizeof(r->res1[0]));
  r->res0[0] = m->res_now[0];
  r->res1[0] = m->res_now[1];
  *z = rxd_equalize(r, c);

  /* Restart the deframer on entry to DFE_EXPORT, then decide the mode */
  if (state == STATE_DFE_EXPORT && r->prev_state != STATE_DFE_EXPORT) {
    rxd_deframer_start(r);
  }
  data_mode = state == STATE_DATA ||
              (r->far_marker &&
               (state == STATE_DFE_EXPORT || state == STATE_SWITCHOVER));
  if (!data_mode && r->rx_data) {
    mz_model_vit_reset(pair);
    r->beat_pending = 0;
  }

  /* Slicer */
  if (data_mode) {
    *y = *z;
    *a = rxd_tentative(*y, rx_bits);
    *e = *y - *a;
  } else {
    int64_t feedback = mz_model_asr64(
        rxd_feedback(r) + ((int64_t)1 << (RXD_S_SHIFT - 1)), RXD_S_SHIFT);
    *y = (int)sat_signed((int64_t)*z - feedback, RXD_Y_BITS);
    *a = *y >= 0 ? RXD_HALF : -RXD_HALF;
    *e = (int)sat_signed((int64_t)*y - *a, ERR_BITS);
  }

  rxd_timing(r, c, state, guard, *y, *a);

  /* Beat of symbol n - 48, then symbol n through the decoder */
  if (data_mode && r->beat_pending) {
    r->beat_valid = 1;
    r->beat = r->beat_next;
    r->beat_bits = r->beat_next_bits;
  }
  r->beat_pending = 0;
  if (data_mode) rxd_data_symbol(r, pair, *y, rx_bits, !r->rx_data);
  r->rx_data = data_mode;
  if (!data_mode) r->data_index = 0;

  rxd_export_bit(r, pair, state, *a);

  /* Keep what the updates of frame n + 1 need */
  r->ffe_adapt = rxd_state_adapts_ffe(state) && ffe_on && !guard;
  r->dfe_adapt = rxd_state_adapts_dfe(state) && ffe_on && !guard && !data_mode;
  r->e_last = *e;
  r->dfe_mu_last = c->dfe_mu;
  r->y_last = *y;
  r->a_last = *a;
  r->prev_state = state;

  /* Keep the sign of y(n) in the history, also for a data-mode decision,
     so that the feedback sum after data mode sees +0.5 for every
     non-negative tentative decision */
  memmove(&r->decisions[1], &r->decisions[0],
          (RXD_DEC_HISTORY - 1) * sizeof(r->decisions[0]));
  r->decisions[0] = *y >= 0 ? RXD_HALF : -RXD_HALF;

  /* Filtered symbols and decision deltas with the taps that formed z(n) */
  for (i = 0; i < FFE_TAPS; i++) m->ffe[i] = rxd_tap_value(r, c, i);
  echo_decision(m, *e);

  *xf0 = m->xf_now[0];
  *xf1 = m->xf_now[1];
  *theta = (int)r->theta;
  *integ = (int)r->integ;
  *rx_data = data_mode;
}

void mz_model_rxd_set_ffe(int pair, int ref_tap, int ref_value,
                          int mu_shift) {
  rxd_config *c;

  if (!pair_get(pair, "mz_model_rxd_set_ffe: bad pair")) return;
  c = &rxd_configs[pair];
  if (range_checked(pair, "mz_model_rxd_set_ffe: reference tap not 0 to 31",
                    ref_tap, 0, FFE_TAPS - 1) &&
      range_checked(pair, "mz_model_rxd_set_ffe: value not 24 bits", ref_value,
                    -(1 << (FFE_BITS - 1)), (1 << (FFE_BITS - 1)) - 1) &&
      range_checked(pair, "mz_model_rxd_set_ffe: mu shift not 2 to 24",
                    mu_shift, RXD_MIN_FFE_MU, RXD_MAX_FFE_MU)) {
    c->ref_tap = ref_tap;
    c->ref_value = ref_value;
    c->ffe_mu = mu_shift;
  }
}

void mz_model_rxd_set_dfe(int pair, int mu_shift) {
  if (!pair_get(pair, "mz_model_rxd_set_dfe: bad pair")) return;
  if (range_checked(pair, "mz_model_rxd_set_dfe: mu shift not 6 to 20",
                    mu_shift, RXD_MIN_DFE_MU, RXD_MAX_DFE_MU)) {
    rxd_configs[pair].dfe_mu = mu_shift;
  }
}

void mz_model_rxd_set_timing(int pair, int kp, int ki, int i_en) {
  rxd_config *c;

  if (!pair_get(pair, "mz_model_rxd_set_timing: bad pair")) return;
  c = &rxd_configs[pair];
  if (range_checked(pair, "mz_model_rxd_set_timing: KP not 0 to 16", kp, 0,
                    RXD_MAX_LOOP_GAIN) &&
      range_checked(pair, "mz_model_rxd_set_timing: KI not 0 to 16", ki, 0,
                    RXD_MAX_LOOP_GAIN) &&
      range_checked(pair, "mz_model_rxd_set_timing: I_EN not 0 or 1", i_en, 0,
                    1)) {
    c->kp = kp;
    c->ki = ki;
    c->i_en = i_en;
  }
}

void mz_model_rxd_set_reference(int pair, int reference) {
  if (!pair_get(pair, "mz_model_rxd_set_reference: bad pair")) return;
  rxd_configs[pair].reference = reference != 0;
}

int mz_model_rxd_data_index(int pair) {
  int64_t index;

  if (!pair_get(pair, "mz_model_rxd_data_index: bad pair")) return -1;
  index = rxds[pair].index_now;
  if (index > INT32_MAX) index -= (int64_t)1 << 32;
  return (int)index;
}

int mz_model_rxd_beat(int pair, int *beat, int *bits) {
  *beat = 0;
  *bits = 0;
  if (!pair_get(pair, "mz_model_rxd_beat: bad pair")) return 0;
  if (!rxds[pair].beat_valid) return 0;
  *beat = rxds[pair].beat;
  *bits = rxds[pair].beat_bits;
  return 1;
}

int mz_model_rxd_growth(int pair, int *growth) {
  *growth = 0;
  if (!pair_get(pair, "mz_model_rxd_growth: bad pair")) return 0;
  *growth = rxds[pair].growth;
  return rxds[pair].growth_valid;
}

int mz_model_rxd_pre_wr(int pair, int *tap, int *value) {
  *tap = 0;
  *value = 0;
  if (!pair_get(pair, "mz_model_rxd_pre_wr: bad pair")) return 0;
  if (!rxds[pair].pre_wr_valid) return 0;
  *tap = rxds[pair].pre_wr_tap;
  *value = rxds[pair].pre_wr_value;
  return 1;
}

int mz_model_rxd_events(int pair) {
  if (!pair_get(pair, "mz_model_rxd_events: bad pair")) return 0;
  return rxds[pair].events;
}

int mz_model_rxd_export_status(int pair) {
  const rxd_model *r;

  if (!pair_get(pair, "mz_model_rxd_export_status: bad pair")) return 0;
  r = &rxds[pair];
  return r->hold_far << RXD_STATUS_HOLD_FAR |
         r->far_ack << RXD_STATUS_FAR_ACK |
         r->far_marker << RXD_STATUS_FAR_MARKER |
         r->locked << RXD_STATUS_LOCKED |
         (int)r->deframer << RXD_STATUS_DEFRAMER |
         r->far_bits << RXD_STATUS_FAR_BITS;
}

int mz_model_rxd_detector(int pair) {
  if (!pair_get(pair, "mz_model_rxd_detector: bad pair")) return 0;
  return rxds[pair].detector;
}

int mz_model_rxd_ffe(int pair, int tap) {
  if (!pair_get(pair, "mz_model_rxd_ffe: bad pair")) return 0;
  if (!range_checked(pair, "mz_model_rxd_ffe: tap not 0 to 31", tap, 0,
                     FFE_TAPS - 1)) {
    return 0;
  }
  return rxd_tap_value(&rxds[pair], &rxd_configs[pair], tap);
}

int mz_model_rxd_dfe(int pair, int tap) {
  if (!pair_get(pair, "mz_model_rxd_dfe: bad pair")) return 0;
  if (!range_checked(pair, "mz_model_rxd_dfe: tap not 1 to 64", tap, 1,
                     PRE_TAPS)) {
    return 0;
  }
  return rxds[pair].dfe[tap - 1];
}

void mz_model_rxd_write_ffe(int pair, int tap, int value) {
  if (!pair_get(pair, "mz_model_rxd_write_ffe: bad pair")) return;
  if (range_checked(pair, "mz_model_rxd_write_ffe: tap not 0 to 31", tap, 0,
                    FFE_TAPS - 1)) {
    rxds[pair].ffe[tap] = (int)sext_bits(value, FFE_BITS);
  }
}

void mz_model_rxd_write_dfe(int pair, int tap, int value) {
  if (!pair_get(pair, "mz_model_rxd_write_dfe: bad pair")) return;
  if (range_checked(pair, "mz_model_rxd_write_dfe: tap not 1 to 64", tap, 1,
                    PRE_TAPS)) {
    rxds[pair].dfe[tap - 1] = (int)sext_bits(value, RXD_DFE_BITS);
  }
}

int mz_model_rxd_export_tap(int pair, int tap) {
  int64_t b;

  if (!pair_get(pair, "mz_model_rxd_export_tap: bad pair")) return 0;
  if (!range_checked(pair, "mz_model_rxd_export_tap: tap not 1 to 64", tap, 1,
                     PRE_TAPS)) {
    return 0;
  }
  b = rxds[pair].dfe[tap - 1];
  return mz_model_sat16(mz_model_asr64(
      b + ((int64_t)1 << (RXD_EXPORT_SHIFT - 1)), RXD_EXPORT_SHIFT));
}
