/* Musanze-EC sequencer and monitor model */

/*
 * This file is included by mz_model.c and is not compiled on its own, so
 * that the simulator still takes a single model source. It uses the pair
 * array, pair_get and model_error of the transmit model.
 */

#define SEQ_COUNT_MAX ((1u << 20) - 1u)
#define SEQ_QUIET_MAX ((1u << 21) - 1u)
#define SEQ_LOSS_MAX 0xFFFFu
#define SEQ_SEGMENTS 7
#define MON_GROWTH_MAX ((1u << 24) - 1u)
#define MON_V_SHIFT 6
#define MON_GROWTH_SHIFT 8
#define RES_FIELD_BITS 20
#define ERR_FIELD_BITS 16
#define GROWTH_MAX 8128

/* Register offsets taken by mz_model_seq_set */
#define OFF_SEQ_CTRL 0x02C
#define OFF_RX_FFE_CTRL 0x148
#define OFF_MON_CTRL 0x180
#define OFF_SEQ_QUIET 0x1C0
#define OFF_SEQ_SEG2 0x1C4
#define OFF_SEQ_SEG3 0x1C8
#define OFF_SEQ_SEG4 0x1CC
#define OFF_SEQ_SEG5 0x1D0
#define OFF_SEQ_GUARD 0x1D4
#define OFF_SEQ_EXPORT_TIMEOUT 0x1D8
#define OFF_SEQ_SILENCE_TIMEOUT 0x1DC
#define OFF_SEQ_ED_LEVEL 0x1E0
#define OFF_SEQ_ERLE_MIN 0x1E4
#define OFF_SEQ_MSE_MAX 0x1E8
#define OFF_SEQ_LOS_METRIC 0x1EC
#define OFF_SEQ_LOS_COUNT 0x1F0

/* SEQ_STATUS fields */
#define SEQ_ST_ONSET_WAIT (1u << 4)
#define SEQ_ST_ENERGY (1u << 5)
#define SEQ_ST_GUARD (1u << 6)
#define SEQ_ST_RX_DATA (1u << 7)
#define SEQ_ST_FAIL_CAUSE_SHIFT 8
#define SEQ_ST_FFE_ON (1u << 11)

typedef struct {
  int enable;
  int mon_shift;
  int ed_shift;
  uint32_t ffe_start;
  uint32_t quiet;
  uint32_t seg_len[SEQ_SEGMENTS];
  uint32_t guard;
  uint32_t export_timeout;
  uint32_t silence_timeout;
  uint32_t ed_level;
  uint32_t erle_min;
  uint32_t mse_max;
  uint32_t los_metric;
  uint32_t los_count;
} seq_config;

typedef struct {
  int state;
  int segment;
  uint32_t count;
  uint32_t quiet_count;
  int quiet_reached;
  uint32_t loss_count;
  uint32_t export_count;
  int fail_cause;
  int ffe_on;
  int rx_data;
  int manual;
  int role;
  int guard;

  uint32_t pwr_d;
  uint32_t pwr_r;
  uint32_t pwr_e;
  uint32_t pwr_ed;
  uint32_t pm_growth;
  int data_frame;
} seq_model;

static seq_config seq_configs[MAX_PAIRS];
static seq_model seqs[MAX_PAIRS];

static void seq_config_reset(seq_config *c) {
  memset(c, 0, sizeof(*c));
  c->mon_shift = 10;
  c->ed_shift = 6;
  c->ffe_start = 4096;
  c->quiet = 2048;
  c->seg_len[2] = 16384;
  c->seg_len[3] = 16384;
  c->seg_len[4] = 32768;
  c->seg_len[5] = 32768;
  c->guard = 1024;
  c->export_timeout = 65536;
  c->silence_timeout = 524288;
  c->ed_level = 0x00004000u;
  c->erle_min = 31623;
  c->mse_max = 0x00040000u;
  c->los_metric = 0x019000u;
  c->los_count = 256;
}

static void seq_clear(int pair) {
  memset(&seqs[pair], 0, sizeof(seqs[pair]));
  seqs[pair].state = STATE_IDLE;
}

static void seq_init(void) {
  int i;
  for (i = 0; i < MAX_PAIRS; i++) {
    seq_config_reset(&seq_configs[i]);
    seq_clear(i);
  }
}

void mz_model_seq_set(int pair, int offset, unsigned value) {
  seq_config *c;

  if (!pair_get(pair, "mz_model_seq_set: bad pair")) return;
  c = &seq_configs[pair];
  switch (offset) {
    case OFF_SEQ_CTRL: c->enable = value & 1u; break;
    case OFF_RX_FFE_CTRL: c->ffe_start = value >> 16; break;
    case OFF_MON_CTRL:
      c->mon_shift = (int)(value & 0x1Fu);
      c->ed_shift = (int)((value >> 8) & 0x1Fu);
      break;
    case OFF_SEQ_QUIET: c->quiet = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_SEG2: c->seg_len[2] = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_SEG3: c->seg_len[3] = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_SEG4: c->seg_len[4] = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_SEG5: c->seg_len[5] = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_GUARD: c->guard = value & 0xFFFFu; break;
    case OFF_SEQ_EXPORT_TIMEOUT: c->export_timeout = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_SILENCE_TIMEOUT: c->silence_timeout = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_ED_LEVEL: c->ed_level = value; break;
    case OFF_SEQ_ERLE_MIN: c->erle_min = value & SEQ_COUNT_MAX; break;
    case OFF_SEQ_MSE_MAX: c->mse_max = value; break;
    case OFF_SEQ_LOS_METRIC: c->los_metric = value & 0xFFFFFFu; break;
    case OFF_SEQ_LOS_COUNT: c->los_count = value & 0xFFFFu; break;
    default: model_error("mz_model_seq_set: offset not a sequencer register", pair, offset);
  }
}

/* Leaky power, PWR + ((V - PWR) >> K) with a rounding-down shift */
static uint32_t leaky(uint32_t power, uint64_t v, int shift) {
  int64_t step = mz_model_asr64((int64_t)v - (int64_t)power, shift);
  return (uint32_t)((int64_t)power + step);
}

/* V of a Q1.18 value, min(v^2 >> 6, 2^32 - 1) */
static uint64_t square_q118(int v) {
  uint64_t sq = (uint64_t)((int64_t)v * v) >> MON_V_SHIFT;
  return sq > 0xFFFFFFFFull ? 0xFFFFFFFFull : sq;
}

static int seq_in_guard(const seq_model *s, const seq_config *c) {
  return (s->state == STATE_ECHO_TRAIN || s->state == STATE_FAR_TRAIN ||
          s->state == STATE_DUPLEX_TRAIN) &&
         s->count < c->guard;
}

int mz_model_seq_guard(int pair) {
  if (!pair_get(pair, "mz_model_seq_guard: bad pair")) return 0;
  return seqs[pair].guard;
}

/* Segment of a state that the sequencer takes over from a manual state, the later one of its role */
static int segment_of(int state, int role) {
  switch (state) {
    case STATE_SILENCE: return 1;
    case STATE_ECHO_TRAIN: return role == ROLE_MASTER ? 4 : 3;
    case STATE_FAR_TRAIN: return role == ROLE_MASTER ? 3 : 4;
    case STATE_DUPLEX_TRAIN: return 5;
    case STATE_DFE_EXPORT: return 6;
    case STATE_SWITCHOVER:
    case STATE_DATA: return 7;
    default: return 0;
  }
}

/* Segments in which the far end must transmit */
static int seq_far_segment(const seq_model *s, int role) {
  if (role == ROLE_MASTER) {
    return (s->state == STATE_FAR_TRAIN && s->segment == 3) ||
           s->state == STATE_DUPLEX_TRAIN;
  }
  return s->state == STATE_FAR_TRAIN && (s->segment == 2 || s->segment == 4);
}

static int seq_fail(seq_model *s, int cause) {
  s->fail_cause = cause;
  return STATE_FAIL;
}

/*
 * Count the quiet symbols of SILENCE up to symbol n, whether or not the
 * sequencer runs. Once the count has reached the figure of the role,
 * quiet_reached stays set until the pair leaves SILENCE, so it arms the
 * slave and spares either role the silence timeout.
 */
static int seq_quiet(seq_model *s, const seq_config *c, int role, int energy) {
  uint32_t figure = role == ROLE_MASTER ? 2u * c->quiet : c->quiet;
  if (energy) {
    s->quiet_count = 0;
  } else if (s->quiet_count < SEQ_QUIET_MAX) {
    s->quiet_count++;
  }
  if (s->quiet_count < figure) return 0;
  s->quiet_reached = 1;
  return 1;
}

/*
 * Count the lost symbols of DATA up to symbol n, whether or not the
 * sequencer runs, so that a count that passed SEQ_LOS_COUNT while stopped
 * acts at the first boundary after it runs again.
 */
static void seq_loss(seq_model *s, const seq_config *c, int energy) {
  if (energy && s->pm_growth <= c->los_metric) {
    s->loss_count = 0;
  } else if (s->loss_count < SEQ_LOSS_MAX) {
    s->loss_count++;
  }
}

/* Transition of the running sequencer at the boundary that ends the frame */
static int seq_next(seq_model *s, const seq_config *c, int role, int energy,
                    int hold_far, int far_ack, int far_marker, int ack_sent,
                    int rx_data, int tx_data, int *events) {
  int last = s->count + 1u >= c->seg_len[s->segment < SEQ_SEGMENTS ? s->segment : 0];
  int far_due = last || s->count == c->guard + (1u << c->ed_shift);
  int armed;
  int reached;
  int next;

  /* Go back to SILENCE when a far-end check finds the line quiet */
  if (seq_far_segment(s, role) && far_due && !energy) {
    s->segment = 1;
    return STATE_SILENCE;
  }

  switch (s->state) {
    case STATE_IDLE:
      s->segment = 1;
      return STATE_SILENCE;

    case STATE_SILENCE:
      armed = role != ROLE_MASTER && s->quiet_reached;
      reached = seq_quiet(s, c, role, energy);
      if (armed) {
        if (!energy) return STATE_SILENCE;
        s->segment = 2;
        return STATE_FAR_TRAIN;
      }
      if (reached && role == ROLE_MASTER) {
        s->segment = 2;
        return STATE_ECHO_TRAIN;
      }
      if (reached) return STATE_SILENCE;

      /* A figure reached while the sequencer was stopped still spares the timeout */
      if (!s->quiet_reached && s->count + 1u >= c->silence_timeout) return seq_fail(s, 1);
      return STATE_SILENCE;

    case STATE_ECHO_TRAIN:
    case STATE_FAR_TRAIN:
      if (!last) return s->state;
      if (s->segment == 2 && role == ROLE_MASTER) {
        s->segment = 3;
        return STATE_FAR_TRAIN;
      }
      if (s->segment == 2) {
        s->segment = 3;
        return STATE_ECHO_TRAIN;
      }
      if (s->segment == 3 && role == ROLE_MASTER) {
        s->segment = 4;
        return STATE_ECHO_TRAIN;
      }
      if (s->state == STATE_ECHO_TRAIN &&
          (uint64_t)s->pwr_d < (uint64_t)c->erle_min * s->pwr_r) {
        return seq_fail(s, 2);
      }
      if (s->segment == 3) {
        s->segment = 4;
        return STATE_FAR_TRAIN;
      }
      s->segment = 5;
      return STATE_DUPLEX_TRAIN;

    case STATE_DUPLEX_TRAIN:
      if (!last) return STATE_DUPLEX_TRAIN;
      if (s->pwr_e > c->mse_max) return seq_fail(s, 3);
      s->segment = 6;
      *events |= MZ_MODEL_SEQ_EXPORT_ENTRY;
      return STATE_DFE_EXPORT;

    case STATE_DFE_EXPORT:
    case STATE_SWITCHOVER:
      next = s->state;
      if (s->state == STATE_DFE_EXPORT && hold_far && ack_sent &&
          (far_ack || far_marker)) {
        next = STATE_SWITCHOVER;
        *events |= MZ_MODEL_SEQ_SWITCH_ENTRY;
      } else if (s->state == STATE_SWITCHOVER && tx_data && rx_data) {
        next = STATE_DATA;
      }
      if (next != STATE_DATA && s->export_count + 1u >= c->export_timeout) {
        *events &= ~MZ_MODEL_SEQ_SWITCH_ENTRY;
        return seq_fail(s, 4);
      }
      s->segment = next == STATE_DFE_EXPORT ? 6 : 7;
      return next;

    case STATE_DATA:
      if (s->loss_count >= c->los_count) {
        *events |= MZ_MODEL_SEQ_SIGNAL_LOST;
        s->segment = 1;
        return STATE_SILENCE;
      }
      return STATE_DATA;

    default:
      return s->state;
  }
}

void mz_model_seq_symbol(int pair, int role, int manual, int manual_next,
                         int forced, int dg0,
                         int res0, int e, int growth_valid, int growth,
                         int rx_data, int hold_far, int far_ack,
                         int far_marker, int ack_sent, int tx_data,
                         int *next_state, int *events) {
  seq_model *s;
  const seq_config *c;
  int energy;
  int data_frame;
  int next;

  *events = 0;
  *next_state = STATE_IDLE;
  if (!pair_get(pair, "mz_model_seq_symbol: bad pair")) return;
  s = &seqs[pair];
  c = &seq_configs[pair];
  *next_state = s->state;

  if (forced > STATE_FAIL || forced < -1) {
    model_error("mz_model_seq_symbol: forced state not -1 to 8", pair, forced);
    forced = -1;
  }
  if (!in_signed_range(dg0, RES_FIELD_BITS) || !in_signed_range(res0, RES_FIELD_BITS)) {
    model_error("mz_model_seq_symbol: dg_0 or residual_0 not 20 bits", pair,
                in_signed_range(dg0, RES_FIELD_BITS) ? res0 : dg0);
  }
  if (!in_signed_range(e, ERR_FIELD_BITS)) {
    model_error("mz_model_seq_symbol: slicer error not 16 bits", pair, e);
  }
  if (growth_valid && (growth < 0 || growth > GROWTH_MAX)) {
    model_error("mz_model_seq_symbol: growth not 0 to 8128", pair, growth);
  }

  /* Update the monitors with symbol n at the end of slot 44 */
  s->pwr_d = leaky(s->pwr_d, square_q118(dg0), c->mon_shift);
  s->pwr_r = leaky(s->pwr_r, square_q118(res0), c->mon_shift);
  s->pwr_e = leaky(s->pwr_e, (uint64_t)((int64_t)e * e), c->mon_shift);
  s->pwr_ed = leaky(s->pwr_ed, square_q118(res0), c->ed_shift);

  /* Clear the growth average in the first frame with RX_DATA set in slot
     44. After the far end's marker that is the marker's own frame, whose
     symbol is not yet a receive DATA symbol. */
  data_frame = rx_data ||
               (far_marker && (s->state == STATE_DFE_EXPORT ||
                               s->state == STATE_SWITCHOVER));
  if (data_frame && !s->data_frame) {
    s->pm_growth = 0;
  } else if (data_frame && growth_valid) {
    s->pm_growth = leaky(s->pm_growth, (uint64_t)growth << MON_GROWTH_SHIFT,
                         c->mon_shift) & MON_GROWTH_MAX;
  }
  s->data_frame = data_frame;
  energy = s->pwr_ed >= c->ed_level;

  /* Decide the state of frame n + 1 */
  if (s->state == STATE_DATA) seq_loss(s, c, energy);
  if (forced >= 0) {
    next = forced;
  } else if (manual || !c->enable) {
    next = s->state;
    if (s->state == STATE_SILENCE) seq_quiet(s, c, role, energy);
  } else {
    if (s->segment == 0) s->segment = segment_of(s->state, role);
    next = seq_next(s, c, role, energy, hold_far, far_ack, far_marker,
                    ack_sent, rx_data, tx_data, events);
  }
  if (next == STATE_FAIL && s->state != STATE_FAIL && forced < 0) {
    *events |= MZ_MODEL_SEQ_FAIL;
  }
  s->manual = manual_next;
  s->role = role;

  /* Saturate the export count, so that a timeout passed in a long stop still acts */
  if (s->state == STATE_DFE_EXPORT || s->state == STATE_SWITCHOVER) {
    if (next != STATE_DFE_EXPORT && next != STATE_SWITCHOVER) {
      s->export_count = 0;
    } else if (s->export_count < SEQ_COUNT_MAX) {
      s->export_count++;
    }
  }

  /* Counts of the new state */
  if (next != s->state) {
    s->count = 0;
    s->quiet_count = 0;
    s->quiet_reached = 0;
    s->loss_count = 0;
    if (next == STATE_DFE_EXPORT) s->export_count = 0;
    if (next == STATE_IDLE || next == STATE_FAIL) s->segment = 0;
  } else if (s->count < SEQ_COUNT_MAX) {
    s->count++;
  }
  if (forced >= 0) s->segment = 0;
  s->state = next;

  /* Latch the guard before a commit at this boundary can change SEQ_GUARD */
  s->guard = seq_in_guard(s, c);

  /* The equalizer starts at its FAR_TRAIN count and stops in IDLE, SILENCE and FAIL */
  if (next == STATE_IDLE || next == STATE_SILENCE || next == STATE_FAIL) {
    s->ffe_on = 0;
  } else if (next == STATE_FAR_TRAIN && s->count == c->ffe_start) {
    s->ffe_on = 1;
  }
  s->rx_data = rx_data;
  *next_state = next;
}

int mz_model_seq_status(int pair) {
  seq_model *s;
  const seq_config *c;
  unsigned status = 0;

  if (!pair_get(pair, "mz_model_seq_status: bad pair")) return 0;
  s = &seqs[pair];
  c = &seq_configs[pair];
  if (!s->manual && s->state != STATE_IDLE && s->state != STATE_FAIL) {
    status |= (unsigned)(s->segment ? s->segment : segment_of(s->state, s->role));
  }
  if (!s->manual && c->enable && s->role != ROLE_MASTER && s->state == STATE_SILENCE &&
      s->quiet_reached) {
    status |= SEQ_ST_ONSET_WAIT;
  }
  if (s->pwr_ed >= c->ed_level) status |= SEQ_ST_ENERGY;
  if (s->guard) status |= SEQ_ST_GUARD;
  if (s->rx_data) status |= SEQ_ST_RX_DATA;
  status |= (unsigned)s->fail_cause << SEQ_ST_FAIL_CAUSE_SHIFT;
  if (s->ffe_on) status |= SEQ_ST_FFE_ON;
  return (int)status;
}

int mz_model_seq_count(int pair) {
  if (!pair_get(pair, "mz_model_seq_count: bad pair")) return 0;
  return (int)seqs[pair].count;
}

int mz_model_seq_monitor(int pair, int which) {
  seq_model *s;

  if (!pair_get(pair, "mz_model_seq_monitor: bad pair")) return 0;
  s = &seqs[pair];
  switch (which) {
    case MZ_MODEL_MON_PWR_D: return (int)s->pwr_d;
    case MZ_MODEL_MON_PWR_R: return (int)s->pwr_r;
    case MZ_MODEL_MON_PWR_E: return (int)s->pwr_e;
    case MZ_MODEL_MON_PWR_ED: return (int)s->pwr_ed;
    case MZ_MODEL_MON_PM_GROWTH: return (int)s->pm_growth;
    default:
      model_error("mz_model_seq_monitor: no such monitor", pair, which);
      return 0;
  }
}

int mz_model_seq_state(int pair) {
  if (!pair_get(pair, "mz_model_seq_state: bad pair")) return STATE_IDLE;
  return seqs[pair].state;
}
