/* Musanze-EC transmit path model */
#include "mz_model.h"
#include "mz_model_int.h"

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define MAX_PAIRS 4

#define STATE_IDLE 0
#define STATE_SILENCE 1
#define STATE_ECHO_TRAIN 2
#define STATE_FAR_TRAIN 3
#define STATE_DUPLEX_TRAIN 4
#define STATE_DFE_EXPORT 5
#define STATE_SWITCHOVER 6
#define STATE_DATA 7
#define STATE_FAIL 8

#define ROLE_MASTER 0
#define ROLE_SLAVE 1

#define SYMBOL_BITS 12
#define SAMPLE_BITS 16
#define COEF_BITS 16
#define PRE_TAPS 64
#define EXPORT_TAPS 64
#define SHP_PHASES 4
#define SHP_TAPS 24
#define SHP_COEFS (SHP_PHASES * SHP_TAPS)
#define SHP_BANKS 2
#define LINE_LEN PRE_TAPS

#define TRAIN_BITS 15
#define TRAIN_MASK ((1u << TRAIN_BITS) - 1u)
#define TRAIN_LEVEL 0x400
#define SCRAMBLER_BITS 23
#define SCRAMBLER_MASK ((1u << SCRAMBLER_BITS) - 1u)
#define TRELLIS_RESET 0u

#define MIN_TX_BITS 3
#define MAX_TX_BITS 6
#define PRE_FRAC 13
#define SHP_SHIFT 10

#define CRC_POLY 0x1021u
#define CRC_INIT 0xFFFFu
#define SYNC_WORD 0x1ACFFC1Du
#define SYNC_LEN 32
#define HEADER_LEN 8
#define COEF_FIELD_LEN (EXPORT_TAPS * COEF_BITS)
#define CRC_LEN 16
#define HEADER_POS SYNC_LEN
#define COEF_POS (HEADER_POS + HEADER_LEN)
#define CRC_POS (COEF_POS + COEF_FIELD_LEN)
#define FRAME_LEN (CRC_POS + CRC_LEN)
#define HEADER_BITS_SHIFT 5
#define HEADER_ACK_SHIFT 4
#define MARKER_LEN 128

enum switch_step { SWITCH_FINISH, SWITCH_MARKER, SWITCH_DATA };

typedef struct {
  int role;

  int shp[SHP_BANKS][SHP_COEFS];
  int pre_stage[PRE_TAPS];
  int pre_active[PRE_TAPS];
  int export_bank[EXPORT_TAPS];

  int delay_line[LINE_LEN];

  uint32_t train;
  uint32_t scrambler;
  unsigned trellis;

  int prev_state;
  int prev_data;
  enum switch_step switch_step;
  int export_pos;
  int marker_pos;
  unsigned header;
  unsigned crc;
  uint32_t data_index;

  int last_kind;
  int last_export_pos;
  int last_marker_pos;
  int64_t last_data_index;
  int last_level;

  uint32_t symbols;
} pair_model;

static pair_model pairs[MAX_PAIRS];
static int active_pairs = MAX_PAIRS;
static int error_count;
static int initialized;

/* Report a refused call */
static void model_error(const char *what, int pair, int value) {
  error_count++;
  fprintf(stderr, "mz_model: error: %s (pair %d, value %d)\n", what, pair,
          value);
}

static pair_model *pair_get(int pair, const char *caller) {
  /* Start from reset values if the testbench never called the init */
  if (!initialized) mz_model_init(MAX_PAIRS);

  if (pair < 0 || pair >= active_pairs) {
    model_error(caller, pair, pair);
    return NULL;
  }
  return &pairs[pair];
}

/* Echo canceller, step control and receiver front end, one source file for
   the simulator */
#include "mz_model_echo.c"

int64_t mz_model_asr64(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return ~((~value) >> shift);
}

int mz_model_wrap12(int64_t value) {
  uint32_t low = (uint32_t)((uint64_t)value & 0xFFFu);
  return (int)(low ^ 0x800u) - 0x800;
}

int mz_model_sext16(int64_t value) {
  uint32_t low = (uint32_t)((uint64_t)value & 0xFFFFu);
  return (int)(low ^ 0x8000u) - 0x8000;
}

int mz_model_sat16(int64_t value) {
  if (value > INT16_MAX) return INT16_MAX;
  if (value < INT16_MIN) return INT16_MIN;
  return (int)value;
}

unsigned mz_model_crc16_bit(unsigned crc, unsigned bit) {
  unsigned feedback = ((crc >> 15) ^ bit) & 1u;
  crc = (crc << 1) & 0xFFFFu;
  if (feedback) crc ^= CRC_POLY;
  return crc;
}

int mz_model_map_level(unsigned index, int bits) {
  int levels = 1 << (bits + 1);
  int step = 1 << (SYMBOL_BITS - 2 - bits);
  return (2 * (int)index + 1 - levels) * step;
}

unsigned mz_model_trellis_step(unsigned *state, unsigned u) {
  unsigned s0 = *state & 1u;
  unsigned s1 = (*state >> 1) & 1u;
  unsigned s2 = (*state >> 2) & 1u;
  unsigned s3 = (*state >> 3) & 1u;
  unsigned z1 = u & 1u;
  unsigned z0 = s0;

  *state = ((s1 ^ s0) << 0) | ((s2 ^ z1) << 1) | (s3 << 2) | (s0 << 3);
  return (z1 << 1) | z0;
}

/* Bit k of the history is the value k + 1 steps back */
static unsigned history_bit(uint32_t history, int back) {
  return (history >> (back - 1)) & 1u;
}

unsigned mz_model_train_step(uint32_t *gen, unsigned e, int role) {
  int tap = role == ROLE_SLAVE ? 11 : 14;
  unsigned s = (e & 1u) ^ history_bit(*gen, tap) ^ history_bit(*gen, 15);

  *gen = ((*gen << 1) | s) & TRAIN_MASK;
  return s;
}

/* Taps of the DATA scrambler, shared with the receive descrambler */
static unsigned scrambler_feedback(uint32_t history, int role) {
  int tap = role == ROLE_SLAVE ? 5 : 18;
  return history_bit(history, tap) ^ history_bit(history, SCRAMBLER_BITS);
}

unsigned mz_model_scramble_bit(uint32_t *scrambler, unsigned d, int role) {
  unsigned c = (d & 1u) ^ scrambler_feedback(*scrambler, role);

  *scrambler = ((*scrambler << 1) | c) & SCRAMBLER_MASK;
  return c;
}

/* Trellis decoder and descrambler of the receiver, one source file for the
   simulator */
#include "mz_model_viterbi.c"

/* Sequencer and monitors, one source file for the simulator */
#include "mz_model_seq.c"
/* Equalizer, timing loop and decision unit, and the floating-point model */
#include "mz_model_rx.c"
#include "mz_model_float.c"

static void pair_clear(pair_model *p, int role) {
  memset(p, 0, sizeof(*p));
  p->role = role;
  p->train = TRAIN_MASK;
  p->scrambler = SCRAMBLER_MASK;
  p->trellis = TRELLIS_RESET;
  p->prev_state = STATE_IDLE;
  p->switch_step = SWITCH_MARKER;
  p->crc = CRC_INIT;
  p->last_kind = MZ_MODEL_KIND_ZERO;
  p->last_export_pos = -1;
  p->last_marker_pos = -1;
  p->last_data_index = -1;
}

void mz_model_init(int num_pairs) {
  int i;

  if (num_pairs < 1 || num_pairs > MAX_PAIRS) {
    model_error("mz_model_init: pair count out of range", -1, num_pairs);
    num_pairs = MAX_PAIRS;
  }
  active_pairs = num_pairs;
  initialized = 1;
  for (i = 0; i < MAX_PAIRS; i++) pair_clear(&pairs[i], ROLE_MASTER);
  echo_init();
  for (i = 0; i < MAX_PAIRS; i++) vit_clear(i);
  seq_init();
  rxd_init();
}

void mz_model_pair_reset(int pair) {
  pair_model *p = pair_get(pair, "mz_model_pair_reset: bad pair");

  if (!p) return;
  pair_clear(p, p->role);
  echo_pair_clear(pair);
  vit_clear(pair);
  seq_clear(pair);
  rxd_clear(pair);
}

void mz_model_set_role(int pair, int role) {
  pair_model *p = pair_get(pair, "mz_model_set_role: bad pair");

  if (!p) return;
  if (role != ROLE_MASTER && role != ROLE_SLAVE) {
    model_error("mz_model_set_role: role not 0 or 1", pair, role);
    return;
  }
  p->role = role;
}

void mz_model_write_shp(int pair, int bank, int tap, int value) {
  pair_model *p = pair_get(pair, "mz_model_write_shp: bad pair");

  if (!p) return;
  if (bank < 0 || bank >= SHP_BANKS) {
    model_error("mz_model_write_shp: bank not 0 or 1", pair, bank);
    return;
  }
  if (tap < 0 || tap >= SHP_COEFS) {
    model_error("mz_model_write_shp: tap not 0 to 95", pair, tap);
    return;
  }
  p->shp[bank][tap] = mz_model_sext16(value);
}

void mz_model_write_pre_stage(int pair, int tap, int value) {
  pair_model *p = pair_get(pair, "mz_model_write_pre_stage: bad pair");

  if (!p) return;
  if (tap < 1 || tap > PRE_TAPS) {
    model_error("mz_model_write_pre_stage: tap not 1 to 64", pair, tap);
    return;
  }
  p->pre_stage[tap - 1] = mz_model_sext16(value);
}

void mz_model_write_export(int pair, int tap, int value) {
  pair_model *p = pair_get(pair, "mz_model_write_export: bad pair");

  if (!p) return;
  if (tap < 1 || tap > EXPORT_TAPS) {
    model_error("mz_model_write_export: tap not 1 to 64", pair, tap);
    return;
  }
  p->export_bank[tap - 1] = mz_model_sext16(value);
}

void mz_model_pre_load(int pair) {
  pair_model *p = pair_get(pair, "mz_model_pre_load: bad pair");

  if (p) memcpy(p->pre_active, p->pre_stage, sizeof(p->pre_active));
}

static int tx_bits_checked(int pair, int tx_bits) {
  if (tx_bits < MIN_TX_BITS || tx_bits > MAX_TX_BITS) {
    model_error("mz_model_tx_symbol: tx_bits not 3 to 6", pair, tx_bits);
    return tx_bits < MIN_TX_BITS ? MIN_TX_BITS : MAX_TX_BITS;
  }
  return tx_bits;
}

/* Choose what symbol n is from the state in frame n-1 */
static int symbol_kind(pair_model *p, int pair, int state) {
  switch (state) {
    case STATE_IDLE:
    case STATE_SILENCE:
    case STATE_FAR_TRAIN:
    case STATE_FAIL:
      return MZ_MODEL_KIND_ZERO;

    case STATE_ECHO_TRAIN:
    case STATE_DUPLEX_TRAIN:
      return MZ_MODEL_KIND_TRAIN;

    case STATE_DFE_EXPORT:
      if (p->prev_state != STATE_DFE_EXPORT) p->export_pos = 0;
      return MZ_MODEL_KIND_EXPORT;

    case STATE_SWITCHOVER:
      /*
       * Finish only a frame that is partly sent. A frame whose last bit went
       * out with the last DFE_EXPORT symbol is complete, so the marker
       * starts at once.
       */
      if (p->prev_state != STATE_SWITCHOVER) {
        if (p->prev_state == STATE_DFE_EXPORT && p->export_pos != 0) {
          p->switch_step = SWITCH_FINISH;
        } else {
          p->switch_step = SWITCH_MARKER;
          p->marker_pos = 0;
        }
      }
      if (p->switch_step == SWITCH_FINISH) return MZ_MODEL_KIND_EXPORT;
      if (p->switch_step == SWITCH_MARKER) return MZ_MODEL_KIND_MARKER;
      return MZ_MODEL_KIND_DATA;

    case STATE_DATA:
      return MZ_MODEL_KIND_DATA;

    default:
      model_error("mz_model_tx_symbol: state not 0 to 8", pair, state);
      return MZ_MODEL_KIND_ZERO;
  }
}

/* Give the export frame bit at the present position */
static unsigned export_bit(pair_model *p, int pair, int tx_bits,
                           int export_ack) {
  int pos = p->export_pos;
  unsigned bit;

  if (pos == 0) {
    tx_bits = tx_bits_checked(pair, tx_bits);
    p->header = ((unsigned)tx_bits << HEADER_BITS_SHIFT) |
                ((unsigned)(export_ack & 1) << HEADER_ACK_SHIFT);
    p->crc = CRC_INIT;
  }

  if (pos < HEADER_POS) {
    bit = (SYNC_WORD >> (SYNC_LEN - 1 - pos)) & 1u;
  } else if (pos < COEF_POS) {
    bit = (p->header >> (HEADER_LEN - 1 - (pos - HEADER_POS))) & 1u;
  } else if (pos < CRC_POS) {
    /* Read each coefficient bit as it is sent, because the CRC covers the
       bits on the line */
    int offset = pos - COEF_POS;
    unsigned coef = (unsigned)p->export_bank[offset / COEF_BITS] & 0xFFFFu;
    bit = (coef >> (COEF_BITS - 1 - offset % COEF_BITS)) & 1u;
  } else {
    bit = (p->crc >> (CRC_LEN - 1 - (pos - CRC_POS))) & 1u;
  }

  if (pos >= HEADER_POS && pos < CRC_POS) {
    p->crc = mz_model_crc16_bit(p->crc, bit);
  }
  return bit;
}

/* Form a DATA symbol and precode it */
static int data_symbol(pair_model *p, int pair, int tx_bits, int beat_valid,
                       int beat) {
  int bits = tx_bits_checked(pair, tx_bits);
  unsigned payload = beat_valid ? (unsigned)beat : 0u;
  unsigned coded = 0;
  unsigned index;
  int64_t v;
  int k;

  for (k = 0; k < bits; k++) {
    unsigned d = (payload >> k) & 1u;
    coded |= mz_model_scramble_bit(&p->scrambler, d, p->role) << k;
  }

  index = ((coded >> 1) << 2) | mz_model_trellis_step(&p->trellis, coded & 1u);
  p->last_level = mz_model_map_level(index, bits);

  v = (int64_t)p->last_level * ((int64_t)1 << PRE_FRAC);
  for (k = 1; k <= PRE_TAPS; k++) {
    v -= (int64_t)p->pre_active[k - 1] * (int64_t)p->delay_line[k - 1];
  }
  return mz_model_wrap12(
      mz_model_asr64(v + ((int64_t)1 << (PRE_FRAC - 1)), PRE_FRAC));
}

void mz_model_tx_symbol(int pair, int state, int tx_bits, int export_ack,
                        int beat_valid, int beat, int shp_bank, int *x,
                        int *dac0, int *dac1, int *dac2, int *dac3,
                        int *tx_data) {
  pair_model *p = pair_get(pair, "mz_model_tx_symbol: bad pair");
  int *dac[SHP_PHASES];
  int kind;
  int symbol = 0;
  int phase;
  int k;

  dac[0] = dac0;
  dac[1] = dac1;
  dac[2] = dac2;
  dac[3] = dac3;
  if (!p) {
    *x = 0;
    for (phase = 0; phase < SHP_PHASES; phase++) *dac[phase] = 0;
    *tx_data = 0;
    return;
  }
  if (shp_bank < 0 || shp_bank >= SHP_BANKS) {
    model_error("mz_model_tx_symbol: shp_bank not 0 or 1", pair, shp_bank);
    shp_bank = 0;
  }

  /* Select the symbol kind */
  kind = symbol_kind(p, pair, state);
  p->last_kind = kind;
  p->last_export_pos = -1;
  p->last_marker_pos = -1;
  p->last_data_index = -1;
  p->last_level = 0;

  /* Form x(n) */
  if (kind == MZ_MODEL_KIND_TRAIN) {
    symbol = mz_model_train_step(&p->train, 0u, p->role) ? TRAIN_LEVEL
                                                         : -TRAIN_LEVEL;
  } else if (kind == MZ_MODEL_KIND_EXPORT) {
    unsigned e = export_bit(p, pair, tx_bits, export_ack);
    symbol = mz_model_train_step(&p->train, e, p->role) ? TRAIN_LEVEL
                                                        : -TRAIN_LEVEL;
    p->last_export_pos = p->export_pos;
    p->export_pos++;
    if (p->export_pos == FRAME_LEN) {
      p->export_pos = 0;
      if (state == STATE_SWITCHOVER) {
        p->switch_step = SWITCH_MARKER;
        p->marker_pos = 0;
      }
    }
  } else if (kind == MZ_MODEL_KIND_MARKER) {
    symbol = mz_model_train_step(&p->train, 1u, p->role) ? TRAIN_LEVEL
                                                         : -TRAIN_LEVEL;
    p->last_marker_pos = p->marker_pos;
    p->marker_pos++;
    if (p->marker_pos == MARKER_LEN) p->switch_step = SWITCH_DATA;
  } else if (kind == MZ_MODEL_KIND_DATA) {
    if (!p->prev_data) p->data_index = 0;
    symbol = data_symbol(p, pair, tx_bits, beat_valid, beat);
    p->last_data_index = p->data_index;
    p->data_index++;
  }

  /* Reset the DATA coder outside DATA */
  if (kind != MZ_MODEL_KIND_DATA) {
    p->scrambler = SCRAMBLER_MASK;
    p->trellis = TRELLIS_RESET;
  }
  p->prev_data = kind == MZ_MODEL_KIND_DATA;
  p->prev_state = state;

  /* Shift x(n) into the delay line */
  memmove(&p->delay_line[1], &p->delay_line[0],
          (LINE_LEN - 1) * sizeof(p->delay_line[0]));
  p->delay_line[0] = symbol;

  /* Shape the four phases */
  for (phase = 0; phase < SHP_PHASES; phase++) {
    int64_t sum = 0;
    for (k = 0; k < SHP_TAPS; k++) {
      sum += (int64_t)p->shp[shp_bank][SHP_PHASES * k + phase] *
             (int64_t)p->delay_line[k];
    }
    *dac[phase] = mz_model_sat16(
        mz_model_asr64(sum + ((int64_t)1 << (SHP_SHIFT - 1)), SHP_SHIFT));
  }

  *x = symbol;
  *tx_data = kind == MZ_MODEL_KIND_DATA;
  p->symbols++;
}

int mz_model_tx_kind(int pair) {
  pair_model *p = pair_get(pair, "mz_model_tx_kind: bad pair");
  return p ? p->last_kind : -1;
}

int mz_model_export_pos(int pair) {
  pair_model *p = pair_get(pair, "mz_model_export_pos: bad pair");
  return p ? p->last_export_pos : -1;
}

int mz_model_marker_pos(int pair) {
  pair_model *p = pair_get(pair, "mz_model_marker_pos: bad pair");
  return p ? p->last_marker_pos : -1;
}

int mz_model_tx_data_index(int pair) {
  pair_model *p = pair_get(pair, "mz_model_tx_data_index: bad pair");
  int64_t index;

  if (!p || p->last_data_index < 0) return -1;

  /* Fold indices past 2^31 onto negative ints as DPI carries them */
  index = p->last_data_index;
  if (index > INT32_MAX) index -= (int64_t)1 << 32;
  return (int)index;
}

int mz_model_tx_level(int pair) {
  pair_model *p = pair_get(pair, "mz_model_tx_level: bad pair");
  return p ? p->last_level : 0;
}

int mz_model_export_header(int pair) {
  pair_model *p = pair_get(pair, "mz_model_export_header: bad pair");
  return p ? (int)p->header : -1;
}

int mz_model_export_crc(int pair) {
  pair_model *p = pair_get(pair, "mz_model_export_crc: bad pair");
  return p ? (int)p->crc : -1;
}

int mz_model_error_count(void) { return error_count; }
