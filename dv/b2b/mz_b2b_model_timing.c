/* Timing loop study on the floating-point receive chain */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mz_b2b_harness.h"
#include "mz_model.h"

#define PAIRS 2
#define ENDS (CHIPS * PAIRS)
#define DFE_TAPS 64
#define UNITS_PER_THETA 3
#define HISTORY 128
#define LAG_MIN 16
#define LAG_MAX 64
#define MAX_RUNS 64

/* Bring-up with every segment long enough for the slave to acquire */
#define SEGMENT 4000
#define DUPLEX 5000
#define RESET_SEGMENT2 16384
#define RESET_SEGMENT3 16384
#define RESET_SEGMENT4 32768
#define RESET_SEGMENT5 32768
#define EXPORT 1200
#define SWITCHOVER 1500
#define PRELOAD_AFTER 100
#define SETTLE 500
#define TRAIN_SPAN 1000

static const int gear_mu[GEARS] = {43690, 21845, 10923, 2731};
static const int gear_length = 1536;
static const char *const state_names[] = {"IDLE", "SILENCE", "ECHO_TRAIN", "FAR_TRAIN",
                                          "DUPLEX_TRAIN", "DFE_EXPORT", "SWITCHOVER", "DATA"};
static const char *const detector_names[] = {"y", "reference", "balance", "gradient"};

typedef struct {
  const char *loop;
  unsigned seed;
  int bits;
  int detector;
  int kp;
  int kp_track;
  int leak;
  int sign;
  int data_symbols;
  int with_next;
  int trace;
  long segments[4];
  int track_early;
} study;

typedef struct {
  long long tau;
  int theta_word;
  int ffe_on;
  int x;
  int on;
  int xs[HISTORY];
  int kinds[HISTORY];
  int levels[HISTORY];
  long count;
  int lag;
  double lag_score[LAG_MAX + 1];
  double train_ee;
  long train_count;
  double data_ee;
  double true_mse[LAG_MAX + 1];
  long data_count;
  long long phase;
  long long low;
  long long high;
  long long data_low;
  long long data_high;
  int tracking;
  int last_word;
  double e_mean;
} timing_end;

typedef struct {
  double lock;
  double slip;
  double train_db;
  double data_db;
  long long wander;
  long long data_wander;
} end_result;

static timing_end ends[CHIPS][PAIRS];
static int shaper[SHAPER_TAPS];

/* Prototypes of the study's hooks in the floating-point model */
void mz_model_float_timing(int pair, int detector, int leak_shift, int balance_sign);
int mz_model_float_export_tap(int pair, int tap);

static int model_pair(int chip, int pair) { return PAIRS * pair + chip; }

/* State of frame n, with SWITCHOVER between DFE_EXPORT and DATA */
static int planned_state(int chip, long n, const long *starts) {
  if (n < starts[0]) return ST_SILENCE;
  if (n < starts[1]) return chip == 0 ? ST_ECHO_TRAIN : ST_FAR_TRAIN;
  if (n < starts[2]) return chip == 0 ? ST_FAR_TRAIN : ST_ECHO_TRAIN;
  if (n < starts[3]) return chip == 0 ? ST_ECHO_TRAIN : ST_FAR_TRAIN;
  if (n < starts[4]) return ST_DUPLEX_TRAIN;
  if (n < starts[5]) return ST_DFE_EXPORT;
  if (n < starts[6]) return ST_SWITCHOVER;
  return ST_DATA;
}

static void usage(const char *program) {
  fprintf(stderr,
          "usage: %s [-loop NAME] [-seed N] [-bits 3..6] [-detector y|reference|balance|gradient]\n"
          "          [-kp 0..16] [-kp-track 0..16] [-leak 0..40] [-sign 1|-1] [-data N] [-starts N]\n"
          "          [-fixed N] [-offset U]\n"
          "          [-no-next] [-trace] [-reset-lengths] [-track-early]\n",
          program);
  exit(2);
}

/* One bring-up from a start offset, with the phase held there or driven by the loop */
static int run(const study *s, long long offset, int hold, end_result *out) {
  long starts[7];
  long last;
  int gain;
  int ffe_mu;
  int reference;
  double peak;

  mz_model_init(ENDS);
  mz_b2b_channel_reset();
  mz_b2b_seed(s->seed);
  if (mz_b2b_load_loop(s->loop, 1, shaper) != 0) return -1;
  gain = strcmp(s->loop, "long") == 0 ? 2 * (int)GAIN_ONE : (int)GAIN_ONE;
  ffe_mu = strcmp(s->loop, "short") == 0 ? 6 : 2;
  peak = mz_b2b_table_symbol_peak(TABLE_CHANNEL) / TABLE_ONE;
  reference = (int)(1.0 / (gain / GAIN_ONE * peak) * FFE_ONE);
  if (reference > FFE_MAX) reference = FFE_MAX;

  /* Configure both chips */
  for (int c = 0; c < CHIPS; c++) {
    for (int p = 0; p < PAIRS; p++) {
      int m = model_pair(c, p);
      mz_model_set_role(m, c);
      for (int j = 0; j < SHAPER_TAPS; j++) {
        mz_model_write_shp(m, 0, j, shaper[j]);
        mz_model_write_shp(m, 1, j, shaper[j]);
      }
      mz_model_rx_set_gain(m, gain);
      for (int i = 0; i < GEARS; i++) mz_model_ec_set_mu_gear(m, i, gear_mu[i]);
      for (int i = 0; i < GEAR_LENGTHS; i++) mz_model_ec_set_gear_len(m, i, gear_length);
      mz_model_rxd_set_ffe(m, REFERENCE_TAP, reference, ffe_mu);
      mz_model_rxd_set_dfe(m, DFE_MU);
      mz_model_rxd_set_timing(m, s->kp, 0, 0);
      mz_model_float_reset(m);
      mz_model_float_config(m);
      mz_model_float_timing(m, s->detector, s->leak, s->sign);
      memset(&ends[c][p], 0, sizeof ends[c][p]);
      ends[c][p].tau = offset;
      ends[c][p].lag = -1;
    }
  }

  /* Place the segments */
  starts[0] = 1 + QUIET;
  starts[1] = starts[0] + s->segments[0];
  starts[2] = starts[1] + s->segments[1];
  starts[3] = starts[2] + s->segments[2];
  starts[4] = starts[3] + s->segments[3];
  starts[5] = starts[4] + EXPORT;
  starts[6] = starts[5] + SWITCHOVER;
  last = starts[6] + SETTLE + s->data_symbols - 1;

  for (long n = 1; n <= last; n++) {
    int previous[CHIPS];
    int state[CHIPS];

    for (int c = 0; c < CHIPS; c++) {
      previous[c] = n == 1 ? ST_IDLE : planned_state(c, n - 1, starts);
      state[c] = planned_state(c, n, starts);
    }

    /* Send x(n) from the state of frame n - 1 */
    for (int c = 0; c < CHIPS; c++) {
      for (int p = 0; p < PAIRS; p++) {
        timing_end *end = &ends[c][p];
        int m = model_pair(c, p);
        int dac[4];
        int tx_data;
        int beat = (int)(mz_b2b_uniform() * (1 << s->bits));
        mz_model_tx_symbol(m, previous[c], s->bits, 0, 1, beat, 0, &end->x, &dac[0], &dac[1],
                           &dac[2], &dac[3], &tx_data);
        end->on = mz_model_tx_kind(m) != 0;
        end->xs[end->count % HISTORY] = end->x;
        end->kinds[end->count % HISTORY] = mz_model_tx_kind(m);
        end->levels[end->count % HISTORY] = mz_model_tx_level(m);
        end->count++;
        for (int i = 0; i < 4; i++) {
          mz_b2b_dac(c, p, (long long)CYCLES_PER_SYMBOL * n + DAC_PERIOD * i + DAC_START, dac[i]);
        }
      }
    }

    /* Load each precoder from the far end's floating-point feedback taps */
    if (n == starts[4] + PRELOAD_AFTER) {
      for (int c = 0; c < CHIPS; c++) {
        for (int p = 0; p < PAIRS; p++) {
          for (int k = 1; k <= DFE_TAPS; k++) {
            mz_model_write_pre_stage(model_pair(c, p), k,
                                     mz_model_float_export_tap(model_pair(1 - c, p), k));
          }
          mz_model_pre_load(model_pair(c, p));
        }
      }
    }

    /* Lower the loop gain for tracking, from DUPLEX_TRAIN or from the end of
       each chip's first FAR_TRAIN */
    for (int c = 0; c < CHIPS; c++) {
      long switch_at = s->track_early ? starts[c == 0 ? 2 : 1] : starts[3];
      if (n != switch_at || s->kp_track == s->kp) continue;
      for (int p = 0; p < PAIRS; p++) {
        mz_model_rxd_set_timing(model_pair(c, p), s->kp_track, 0, 0);
        mz_model_float_config(model_pair(c, p));
      }
    }

    /* Receive symbol n */
    for (int c = 0; c < CHIPS; c++) {
      long since = state[c] == ST_FAR_TRAIN || state[c] == ST_ECHO_TRAIN
                       ? (n < starts[1] ? starts[0] : n < starts[2] ? starts[1]
                          : n < starts[3] ? starts[2] : starts[3])
                       : starts[3];
      for (int p = 0; p < PAIRS; p++) {
        timing_end *end = &ends[c][p];
        timing_end *far = &ends[1 - c][p];
        int m = model_pair(c, p);
        int guard = (state[c] == ST_ECHO_TRAIN || state[c] == ST_FAR_TRAIN ||
                     state[c] == ST_DUPLEX_TRAIN) && n - since < GUARD;
        int data_mode = 0;
        int samples[2];
        int move;
        double y, e;

        if (state[c] == ST_FAR_TRAIN && n - since == FFE_START) end->ffe_on = 1;
        if (end->lag >= 0) {
          data_mode = far->kinds[(far->count - 1 - end->lag) % HISTORY] == MZ_MODEL_KIND_DATA;
        }

        for (int i = 0; i < 2; i++) {
          long long echo, far_signal, next;
          long long nominal = (long long)CYCLES_PER_SYMBOL * (n - 1) + ADC_START + ADC_PERIOD * i;
          long long instant = end->tau + (hold ? 0 : (long long)UNITS_PER_THETA * end->theta_word);
          long long value;
          mz_b2b_adc(c, p, nominal, instant, s->with_next, &echo, &far_signal, &next);
          value = (echo + far_signal + next) >> TABLE_SHIFT;
          value += llround(NOISE_SD * mz_b2b_gaussian());
          value = (value + (1 << (ADC_SHIFT - 1))) >> ADC_SHIFT;
          samples[i] = value > 32767 ? 32767 : value < -32768 ? -32768 : (int)value;
        }
        mz_model_float_symbol(m, state[c], samples[0], samples[1], 1, end->x, end->on, guard,
                              end->ffe_on, s->bits, data_mode, &y, &e);
        end->theta_word = (int)(((uint32_t)mz_model_float_theta(m) >> 16) & 0xFFFFu);

        /* Find the far end's lag in DUPLEX_TRAIN */
        if (n >= starts[4] - TRAIN_SPAN && n < starts[4]) {
          for (int lag = LAG_MIN; lag <= LAG_MAX; lag++) {
            end->lag_score[lag] += y * far->xs[(far->count - 1 - lag) % HISTORY];
          }
          end->train_ee += e * e;
          end->train_count++;
        }
        if (n == starts[4]) {
          end->lag = LAG_MIN;
          for (int lag = LAG_MIN; lag <= LAG_MAX; lag++) {
            if (end->lag_score[lag] > end->lag_score[end->lag]) end->lag = lag;
          }
        }

        /* Follow the phase from the end of the first FAR_TRAIN */
        move = (int16_t)(end->theta_word - end->last_word);
        end->last_word = end->theta_word;
        end->phase += move;
        if (!end->tracking && n >= (c == 0 ? starts[2] : starts[1])) {
          end->tracking = 1;
          end->low = end->high = end->phase;
        }
        if (end->tracking) {
          if (end->phase < end->low) end->low = end->phase;
          if (end->phase > end->high) end->high = end->phase;
        }

        /* Print the phase and the smoothed error now and then */
        end->e_mean += (e * e - end->e_mean) / 256.0;
        if (s->trace && !hold && (n % 500 == 0 || n == last)) {
          printf("symbol %ld %s pair %d: %s, phase %+.4f symbol, mean e^2 %.1f dB\n", n,
                 c ? "slave" : "master", p, state_names[state[c]],
                 (double)(end->tau + (long long)UNITS_PER_THETA * end->phase) / UNITS_PER_SYMBOL,
                 mz_b2b_db(end->e_mean));
        }

        /* Measure DATA */
        if (n == starts[6] + SETTLE) end->data_low = end->data_high = end->phase;
        if (n >= starts[6] + SETTLE && data_mode) {
          for (int lag = LAG_MIN; lag <= LAG_MAX; lag++) {
            double level = far->levels[(far->count - 1 - lag) % HISTORY] / 2048.0;
            double error = y - level;
            error -= 2.0 * floor((error + 1.0) / 2.0);
            end->true_mse[lag] += error * error;
          }
          end->data_ee += e * e;
          end->data_count++;
          if (end->phase < end->data_low) end->data_low = end->phase;
          if (end->phase > end->data_high) end->data_high = end->phase;
        }
      }
    }
  }

  /* Gather each end's figures */
  for (int c = 0; c < CHIPS; c++) {
    for (int p = 0; p < PAIRS; p++) {
      timing_end *end = &ends[c][p];
      end_result *r = &out[c * PAIRS + p];
      long long instant = end->tau + (hold ? 0 : (long long)UNITS_PER_THETA * end->phase);
      int lag = LAG_MIN;

      for (int k = LAG_MIN; k <= LAG_MAX; k++) {
        if (end->true_mse[k] < end->true_mse[lag]) lag = k;
      }
      r->lock = (double)(((instant % UNITS_PER_SYMBOL) + UNITS_PER_SYMBOL) % UNITS_PER_SYMBOL) /
                UNITS_PER_SYMBOL;
      r->slip = (double)(instant - end->tau) / UNITS_PER_SYMBOL;
      r->train_db = mz_b2b_db(end->train_count ? end->train_ee / end->train_count : 0.0);
      r->data_db = mz_b2b_db(end->data_count ? end->true_mse[lag] / end->data_count : 0.0);
      r->wander = hold ? 0 : end->high - end->low;
      r->data_wander = hold ? 0 : end->data_high - end->data_low;
      if (end->data_count == 0) return -1;
    }
  }
  if (mz_model_error_count() != 0 || mz_b2b_channel_errors() != 0) return -1;
  return 0;
}

int main(int argc, char **argv) {
  study s = {"short", 1, 3, 0, 12, -1, 0, 1, 2000, 1, 0, {SEGMENT, SEGMENT, SEGMENT, DUPLEX}, 0};
  int start_count = 8;
  long long first_offset = 0;
  int fixed_count = 16;
  end_result loop_runs[MAX_RUNS][ENDS];
  end_result fixed_runs[MAX_RUNS][ENDS];

  /* Read the options */
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-loop") && i + 1 < argc) s.loop = argv[++i];
    else if (!strcmp(argv[i], "-seed") && i + 1 < argc) s.seed = (unsigned)atoi(argv[++i]);
    else if (!strcmp(argv[i], "-bits") && i + 1 < argc) s.bits = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-kp") && i + 1 < argc) s.kp = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-kp-track") && i + 1 < argc) s.kp_track = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-leak") && i + 1 < argc) s.leak = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-sign") && i + 1 < argc) s.sign = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-data") && i + 1 < argc) s.data_symbols = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-starts") && i + 1 < argc) start_count = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-fixed") && i + 1 < argc) fixed_count = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-offset") && i + 1 < argc) first_offset = atoll(argv[++i]);
    else if (!strcmp(argv[i], "-no-next")) s.with_next = 0;
    else if (!strcmp(argv[i], "-trace")) s.trace = 1;
    else if (!strcmp(argv[i], "-track-early")) s.track_early = 1;
    else if (!strcmp(argv[i], "-reset-lengths")) {
      s.segments[0] = RESET_SEGMENT2;
      s.segments[1] = RESET_SEGMENT3;
      s.segments[2] = RESET_SEGMENT4;
      s.segments[3] = RESET_SEGMENT5;
    }
    else if (!strcmp(argv[i], "-detector") && i + 1 < argc) {
      const char *name = argv[++i];
      s.detector = -1;
      for (int d = 0; d < 4; d++) {
        if (!strcmp(name, detector_names[d])) s.detector = d;
      }
    } else {
      usage(argv[0]);
    }
  }
  if (s.kp_track < 0) s.kp_track = s.kp;
  if (s.bits < 3 || s.bits > 6 || s.detector < 0 || s.kp < 0 || s.kp > 16 || s.kp_track > 16 ||
      s.leak < 0 ||
      s.leak > 40 || s.data_symbols < 1 || start_count < 0 || start_count > MAX_RUNS ||
      fixed_count < 0 || fixed_count > MAX_RUNS || first_offset < 0 ||
      first_offset >= UNITS_PER_SYMBOL) {
    usage(argv[0]);
  }
  printf("%s loop, %d bits, seed %u, detector %s, KP %d then %d from %s, I_EN clear, "
         "leak shift %d, sign %d, NEXT %s\n",
         s.loop, s.bits, s.seed, detector_names[s.detector], s.kp, s.kp_track,
         s.track_early ? "the end of the first FAR_TRAIN" : "DUPLEX_TRAIN", s.leak, s.sign,
         s.with_next ? "from one sibling pair" : "off");
  printf("segments 2 to 4 of %ld, %ld and %ld symbols, DUPLEX_TRAIN %ld, DFE_EXPORT %d, "
         "SWITCHOVER %d, DATA %d + %d\n",
         s.segments[0], s.segments[1], s.segments[2], s.segments[3], EXPORT, SWITCHOVER, SETTLE,
         s.data_symbols);

  /* Run the held phases for the reference */
  for (int k = 0; k < fixed_count; k++) {
    long long offset = (long long)k * UNITS_PER_SYMBOL / fixed_count;
    if (run(&s, offset, 1, fixed_runs[k]) != 0) {
      printf("FAIL: held run at %.4f symbol did not complete\n", (double)offset / UNITS_PER_SYMBOL);
      return 1;
    }
    printf("held %.4f:", (double)offset / UNITS_PER_SYMBOL);
    for (int i = 0; i < ENDS; i++) {
      printf(" [%.1f %.1f]", fixed_runs[k][i].train_db, fixed_runs[k][i].data_db);
    }
    printf("\n");
    fflush(stdout);
  }

  /* Run the loop from each start */
  for (int k = 0; k < start_count; k++) {
    long long offset = (first_offset + (long long)k * UNITS_PER_SYMBOL / start_count) %
                       UNITS_PER_SYMBOL;
    if (run(&s, offset, 0, loop_runs[k]) != 0) {
      printf("FAIL: run from %.4f symbol did not complete\n", (double)offset / UNITS_PER_SYMBOL);
      return 1;
    }
    for (int i = 0; i < ENDS; i++) {
      end_result *r = &loop_runs[k][i];
      printf("start %.4f %s pair %d: lock %.4f, moved %+.3f symbol, training MSE %.1f dB, "
             "DATA error %.1f dB, wander %lld after acquisition, %lld in DATA\n",
             (double)offset / UNITS_PER_SYMBOL, i / PAIRS ? "slave" : "master", i % PAIRS,
             r->lock, r->slip, r->train_db, r->data_db, r->wander, r->data_wander);
    }
    fflush(stdout);
  }

  /* Summarize each end against its best held phase */
  for (int i = 0; i < ENDS; i++) {
    double best = 1e9;
    double best_phase = 0.0;
    double worst = -1e9;
    double locks[MAX_RUNS];
    double gap = 0.0;
    double first = 0.0;
    long long wander = 0;
    long long data_wander = 0;

    for (int k = 0; k < fixed_count; k++) {
      if (fixed_runs[k][i].data_db < best) {
        best = fixed_runs[k][i].data_db;
        best_phase = (double)k / fixed_count;
      }
    }
    for (int k = 0; k < start_count; k++) {
      end_result *r = &loop_runs[k][i];
      locks[k] = r->lock;
      if (r->data_db > worst) worst = r->data_db;
      if (r->wander > wander) wander = r->wander;
      if (r->data_wander > data_wander) data_wander = r->data_wander;
    }

    /* Find the shortest arc that holds every lock point */
    for (int k = 1; k < start_count; k++) {
      double held = locks[k];
      int j = k - 1;
      while (j >= 0 && locks[j] > held) {
        locks[j + 1] = locks[j];
        j--;
      }
      locks[j + 1] = held;
    }
    for (int k = 0; k < start_count && start_count > 0; k++) {
      double next = k + 1 < start_count ? locks[k + 1] : locks[0] + 1.0;
      if (next - locks[k] > gap) {
        gap = next - locks[k];
        first = next - (next >= 1.0 ? 1.0 : 0.0);
      }
    }
    if (start_count == 0) {
      printf("summary %s pair %d: best held phase %.4f with DATA error %.1f dB\n",
             i / PAIRS ? "slave" : "master", i % PAIRS, best_phase, best);
    } else {
      printf("summary %s pair %d: best held phase %.4f with DATA error %.1f dB, locks within "
             "%.4f symbol from %.4f, worst DATA error %.1f dB (%+.1f dB), largest wander %lld, "
             "in DATA %lld\n",
             i / PAIRS ? "slave" : "master", i % PAIRS, best_phase, fixed_count ? best : 0.0,
             1.0 - gap, first, worst, fixed_count ? worst - best : 0.0, wander, data_wander);
    }
    fflush(stdout);
  }
  printf("done\n");
  return 0;
}
