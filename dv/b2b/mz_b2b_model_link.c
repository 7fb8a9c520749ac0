/* Back-to-back data link of the C model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mz_b2b_harness.h"
#include "mz_model.h"

#define PAIRS 2
#define DFE_TAPS 64
#define FFE_TAPS 32
#define UNITS_PER_THETA 3
#define SLICER_ONE 32768.0
#define TRACEBACK 48
#define MAX_BEATS 65536

/* Plan of the data tests of the back-to-back testbench */
#define SEGMENT2 1000
#define SEGMENT3 6000
#define SEGMENT4 6000
#define SEGMENT5 3000
#define PRELOAD_AFTER 100
#define EXPORT_HOLD 300
#define SETTLE 500
#define PAYLOAD_SETTLE 100
#define MSE_TOLERANCE_DB 0.5
#define WANDER_LIMIT 4096
#define CURSOR_SPAN 1000
#define LEVEL_HISTORY 128
#define LAG_MIN 16
#define LAG_MAX 64

static const int gear_mu[GEARS] = {43690, 21845, 10923, 2731};
static const int gear_length = 1536;

typedef struct {
  int state;
  long since;
} chip_state;

typedef struct {
  long long tau;
  int theta_word;
  int ffe_on;
  int x;
  int on;
  int tx_beats[MAX_BEATS];
  int tx_count;
  int rx_beats[MAX_BEATS];
  int rx_count;
  double mse_fixed;
  long mse_count;
  long long phase;
  long long phase_low;
  long long phase_high;
  int last_word;
  int levels[LEVEL_HISTORY];
  long level_count;
  double train_ya;
  double train_aa;
  double train_ee;
  long train_count;
  double true_mse[LAG_MAX + 1];
} link_end;

static chip_state chips[CHIPS];
static link_end ends[CHIPS][PAIRS];

static const char *const state_names[] = {"IDLE", "SILENCE", "ECHO_TRAIN", "FAR_TRAIN",
                                          "DUPLEX_TRAIN", "DFE_EXPORT", "SWITCHOVER", "DATA"};

static int model_pair(int chip, int pair) { return PAIRS * pair + chip; }

/* Received beats against the far end's payload at the best lag */
static int payload_errors(const link_end *end, const link_end *far, int *compared,
                          int *offset) {
  int best = 0;
  int best_errors = 1 << 30;
  int errors = 0;

  for (int lag = -TRACEBACK; lag <= 2 * TRACEBACK; lag++) {
    int mismatches = 0;
    for (int i = PAYLOAD_SETTLE; i < PAYLOAD_SETTLE + 200 && i < end->rx_count; i++) {
      int j = i - lag;
      if (j < 0 || j >= far->tx_count || far->tx_beats[j] != end->rx_beats[i]) mismatches++;
    }
    if (mismatches < best_errors) {
      best_errors = mismatches;
      best = lag;
    }
  }
  *compared = 0;
  for (int i = PAYLOAD_SETTLE; i < end->rx_count; i++) {
    int j = i - best;
    if (j < 0 || j >= far->tx_count) break;
    (*compared)++;
    if (far->tx_beats[j] != end->rx_beats[i]) errors++;
  }
  *offset = best;
  return errors;
}

static void usage(const char *program) {
  fprintf(stderr,
          "usage: %s [-loop short|medium|long] [-seed N] [-bits 3..6] [-data N]\n"
          "          [-share S] [-seg5 N] [-offset U] [-ffe-mu 2..24] [-dfe-mu 6..20]\n"
          "          [-ffe-mu-data 2..24] [-ideal-echo] [-no-next]\n",
          program);
  exit(2);
}

int main(int argc, char **argv) {
  const char *loop = "short";
  unsigned seed = 1;
  int bits = 3;
  int data_symbols = 3000;
  int segment5 = SEGMENT5;
  double share = 1.0;
  long long fixed_offset = -1;
  int ideal_echo = 0;
  int with_next = 1;
  int shaper[SHAPER_TAPS];
  long starts[6];
  long last;
  int gain;
  int ffe_mu = 0;
  int dfe_mu = DFE_MU;
  int ffe_mu_data = 0;
  int reference;
  double peak;
  int failures = 0;

  /* Read the options */
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-loop") && i + 1 < argc) loop = argv[++i];
    else if (!strcmp(argv[i], "-seed") && i + 1 < argc) seed = (unsigned)atoi(argv[++i]);
    else if (!strcmp(argv[i], "-bits") && i + 1 < argc) bits = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-data") && i + 1 < argc) data_symbols = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-share") && i + 1 < argc) share = atof(argv[++i]);
    else if (!strcmp(argv[i], "-seg5") && i + 1 < argc) segment5 = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-offset") && i + 1 < argc) fixed_offset = atoll(argv[++i]);
    else if (!strcmp(argv[i], "-ffe-mu") && i + 1 < argc) ffe_mu = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-dfe-mu") && i + 1 < argc) dfe_mu = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-ffe-mu-data") && i + 1 < argc) ffe_mu_data = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-ideal-echo")) ideal_echo = 1;
    else if (!strcmp(argv[i], "-no-next")) with_next = 0;
    else usage(argv[0]);
  }
  if (bits < 3 || bits > 6 || data_symbols < 1 || segment5 < 2 * GUARD ||
      (ffe_mu != 0 && (ffe_mu < 2 || ffe_mu > 24)) || dfe_mu < 6 || dfe_mu > 20 ||
      (ffe_mu_data != 0 && (ffe_mu_data < 2 || ffe_mu_data > 24)) ||
      fixed_offset >= UNITS_PER_SYMBOL / 2) {
    usage(argv[0]);
  }
  mz_b2b_seed(seed);

  /* Load the loop and the test shaper */
  if (mz_b2b_load_loop(loop, 1, shaper) != 0) {
    printf("FAIL: the tables of the %s loop could not be read\n", loop);
    return 1;
  }
  gain = strcmp(loop, "long") == 0 ? 2 * (int)GAIN_ONE : (int)GAIN_ONE;
  if (ffe_mu == 0) ffe_mu = strcmp(loop, "short") == 0 ? 6 : 2;
  if (ffe_mu_data == 0) ffe_mu_data = ffe_mu;
  peak = mz_b2b_table_symbol_peak(TABLE_CHANNEL) / TABLE_ONE;
  reference = (int)(share / (gain / GAIN_ONE * peak) * FFE_ONE);
  if (reference > FFE_MAX) reference = FFE_MAX;
  printf("%s loop, NEXT %s, echo %s, %d bits, seed %u\n", loop,
         with_next ? "from the one sibling pair that the model holds" : "off",
         ideal_echo ? "left out and the canceller frozen" : "cancelled by the model", bits,
         seed);
  printf("symbol response peak %.5f of full scale, reference tap %.3f\n", peak,
         reference / FFE_ONE);

  /* Configure the model's four pairs as pairs 0 and 1 of each chip */
  mz_model_init(CHIPS * PAIRS);
  mz_b2b_channel_reset();
  for (int c = 0; c < CHIPS; c++) {
    for (int p = 0; p < PAIRS; p++) {
      int m = model_pair(c, p);
      mz_model_set_role(m, c);
      mz_model_rxd_enable(m, 1);
      for (int j = 0; j < SHAPER_TAPS; j++) {
        mz_model_write_shp(m, 0, j, shaper[j]);
        mz_model_write_shp(m, 1, j, shaper[j]);
      }
      mz_model_rx_set_gain(m, gain);
      for (int i = 0; i < GEARS; i++) mz_model_ec_set_mu_gear(m, i, gear_mu[i]);
      for (int i = 0; i < GEAR_LENGTHS; i++) mz_model_ec_set_gear_len(m, i, gear_length);
      mz_model_ec_set_freeze(m, ideal_echo);
      mz_model_rxd_set_ffe(m, REFERENCE_TAP, reference, ffe_mu);
      mz_model_rxd_set_dfe(m, dfe_mu);
      mz_model_float_reset(m);
      mz_model_float_config(m);
      memset(&ends[c][p], 0, sizeof ends[c][p]);
      ends[c][p].tau = (long long)(mz_b2b_uniform() * (UNITS_PER_SYMBOL / 2));
      if (fixed_offset >= 0) ends[c][p].tau = fixed_offset;
    }
    chips[c].state = ST_IDLE;
    chips[c].since = 0;
  }

  /* Segments of the manual bring-up */
  starts[0] = 1 + QUIET;
  starts[1] = starts[0] + SEGMENT2;
  starts[2] = starts[1] + SEGMENT3;
  starts[3] = starts[2] + SEGMENT4;
  starts[4] = starts[3] + segment5;
  starts[5] = starts[4] + EXPORT_HOLD;
  last = starts[5] + SETTLE + data_symbols - 1;

  for (long n = 1; n <= last; n++) {
    int previous[CHIPS];

    /* Move to the state of frame n */
    for (int c = 0; c < CHIPS; c++) {
      int state = mz_b2b_planned_state(c, n, starts, 6);
      previous[c] = n == 1 ? ST_IDLE : chips[c].state;
      if (state != chips[c].state) {
        chips[c].state = state;
        chips[c].since = n;
        if (c == 0) {
          printf("symbol %ld: master %s, slave %s\n", n, state_names[state],
                 state_names[mz_b2b_planned_state(1, n, starts, 6)]);
        }
      }
      for (int p = 0; p < PAIRS; p++) {
        if (state == ST_FAR_TRAIN && n - chips[c].since == FFE_START) ends[c][p].ffe_on = 1;
      }
    }

    /* Form x(n) from the state of frame n - 1 and send its DAC samples */
    for (int c = 0; c < CHIPS; c++) {
      for (int p = 0; p < PAIRS; p++) {
        link_end *end = &ends[c][p];
        int m = model_pair(c, p);
        int dac[4];
        int tx_data;
        int beat = (int)(mz_b2b_uniform() * (1 << bits));
        mz_model_tx_symbol(m, previous[c], bits, 0, 1, beat, 0, &end->x, &dac[0], &dac[1],
                           &dac[2], &dac[3], &tx_data);
        end->on = mz_model_tx_kind(m) != 0;
        end->levels[end->level_count++ % LEVEL_HISTORY] = mz_model_tx_level(m);
        if (tx_data && end->tx_count < MAX_BEATS) end->tx_beats[end->tx_count++] = beat;
        for (int i = 0; i < 4; i++) {
          mz_b2b_dac(c, p, (long long)CYCLES_PER_SYMBOL * n + DAC_PERIOD * i + DAC_START, dac[i]);
        }
      }
    }

    /* Load each precoder from the far end's feedback taps */
    if (n == starts[4] + PRELOAD_AFTER) {
      printf("symbol %ld: precoders loaded from the far ends' feedback taps\n", n);
      for (int c = 0; c < CHIPS; c++) {
        for (int p = 0; p < PAIRS; p++) {
          for (int k = 1; k <= DFE_TAPS; k++) {
            mz_model_write_pre_stage(model_pair(c, p), k,
                                     mz_model_rxd_export_tap(model_pair(1 - c, p), k));
          }
          mz_model_pre_load(model_pair(c, p));
        }
      }
    }

    /* Set the equalizer's step for DATA */
    if (n == starts[5] && ffe_mu_data != ffe_mu) {
      printf("symbol %ld: equalizer step shift %d\n", n, ffe_mu_data);
      for (int m = 0; m < CHIPS * PAIRS; m++) {
        mz_model_rxd_set_ffe(m, REFERENCE_TAP, reference, ffe_mu_data);
        mz_model_float_config(m);
      }
    }
    if (n == starts[5] + SETTLE) {
      printf("symbol %ld: measuring %d DATA symbols\n", n, data_symbols);
      for (int m = 0; m < CHIPS * PAIRS; m++) mz_model_float_mse_clear(m);
    }

    /* Receive symbol n from the ADC samples taken in frame n - 1 */
    for (int c = 0; c < CHIPS; c++) {
      for (int p = 0; p < PAIRS; p++) {
        link_end *end = &ends[c][p];
        int m = model_pair(c, p);
        int state = chips[c].state;
        int guard = (state == ST_ECHO_TRAIN || state == ST_FAR_TRAIN ||
                     state == ST_DUPLEX_TRAIN) && n - chips[c].since < GUARD;
        int samples[2];
        int echo0, echo1, residual0, residual1, dg0, dg1, delta0, delta1, step, power;
        int products, updates, accumulator_saturations, coefficient_saturations;
        int z, y, a, e, xf0, xf1, theta, integral, rx_data;
        int beat, beat_bits;
        double float_y, float_e;

        for (int i = 0; i < 2; i++) {
          long long echo, far, next;
          long long nominal = (long long)CYCLES_PER_SYMBOL * (n - 1) + ADC_START + ADC_PERIOD * i;
          long long offset = end->tau + (long long)UNITS_PER_THETA * end->theta_word;
          long long value;
          mz_b2b_adc(c, p, nominal, offset, with_next, &echo, &far, &next);
          if (ideal_echo) echo = 0;
          value = ((echo + far + next) >> TABLE_SHIFT) + llround(NOISE_SD * mz_b2b_gaussian());
          value = (value + (1 << (ADC_SHIFT - 1))) >> ADC_SHIFT;
          samples[i] = value > 32767 ? 32767 : value < -32768 ? -32768 : (int)value;
        }

        mz_model_rx_symbol(m, state, samples[0], samples[1], 1, 0, guard, 0, &echo0, &echo1,
                           &residual0, &residual1, &dg0, &dg1, &delta0, &delta1, &step, &power,
                           &products, &updates, &accumulator_saturations,
                           &coefficient_saturations);
        mz_model_rxd_symbol(m, end->ffe_on, 0, 0, bits, &z, &y, &a, &e, &xf0, &xf1, &theta,
                            &integral, &rx_data);
        mz_model_float_symbol(m, state, samples[0], samples[1], 1, end->x, end->on, guard,
                              end->ffe_on, bits, rx_data, &float_y, &float_e);
        end->theta_word = (int)(((unsigned)theta >> 16) & 0xFFFFu);
        if (mz_model_rxd_beat(m, &beat, &beat_bits) && end->rx_count < MAX_BEATS) {
          end->rx_beats[end->rx_count++] = beat;
        }

        /* Measure the cursor at the end of DUPLEX_TRAIN */
        if (n >= starts[4] - CURSOR_SPAN && n < starts[4]) {
          end->train_ya += (double)y * a;
          end->train_aa += (double)a * a;
          end->train_ee += (e / SLICER_ONE) * (e / SLICER_ONE);
          end->train_count++;
        }

        /* Measure the data run */
        if (n >= starts[5] + SETTLE && rx_data) {
          const link_end *far = &ends[1 - c][p];
          int move = (int16_t)(end->theta_word - end->last_word);

          for (int lag = LAG_MIN; lag <= LAG_MAX; lag++) {
            double level = far->levels[(far->level_count - 1 - lag) % LEVEL_HISTORY] / 2048.0;
            double error = y / SLICER_ONE - level;
            error -= 2.0 * floor((error + 1.0) / 2.0);
            end->true_mse[lag] += error * error;
          }
          end->mse_fixed += (e / SLICER_ONE) * (e / SLICER_ONE);
          end->mse_count++;
          end->phase += move;
          if (end->phase < end->phase_low) end->phase_low = end->phase;
          if (end->phase > end->phase_high) end->phase_high = end->phase;
        }
        end->last_word = end->theta_word;
      }
    }
  }

  /* Report and check every end */
  for (int c = 0; c < CHIPS; c++) {
    for (int p = 0; p < PAIRS; p++) {
      link_end *end = &ends[c][p];
      int count;
      int compared;
      int offset;
      double fixed = mz_b2b_db(end->mse_count ? end->mse_fixed / end->mse_count : 0.0);
      double floating = mz_b2b_db(mz_model_float_mse(model_pair(c, p), &count));
      int errors = payload_errors(end, &ends[1 - c][p], &compared, &offset);
      long long wander = end->phase_high - end->phase_low;
      int mse_ok = end->mse_count > 0 && count == end->mse_count &&
                   fabs(fixed - floating) <= MSE_TOLERANCE_DB;
      int beats_ok = errors == 0 && compared > 0;
      int wander_ok = wander <= WANDER_LIMIT;
      int lag = LAG_MIN;

      for (int k = LAG_MIN; k <= LAG_MAX; k++) {
        if (end->true_mse[k] < end->true_mse[lag]) lag = k;
      }
      printf("%s pair %d: cursor %.4f and slicer MSE %.2f dB over the last %ld training "
             "symbols, DATA error against the far end's levels %.2f dB at lag %d\n",
             c ? "slave" : "master", p, end->train_ya / end->train_aa,
             mz_b2b_db(end->train_ee / end->train_count), end->train_count,
             mz_b2b_db(end->mse_count ? end->true_mse[lag] / end->mse_count : 0.0), lag);

      printf("%s pair %d: DATA slicer MSE %.2f dB, float model %.2f dB, over %ld symbols%s\n",
             c ? "slave" : "master", p, fixed, floating, end->mse_count,
             mse_ok ? "" : " (FAIL, tolerance 0.5 dB)");
      printf("%s pair %d: %d decoded beats against the far end's payload at offset %d, "
             "%d wrong%s\n",
             c ? "slave" : "master", p, compared, offset, errors, beats_ok ? "" : " (FAIL)");
      printf("%s pair %d: phase word wander %lld peak to peak (limit %d)%s\n",
             c ? "slave" : "master", p, wander, WANDER_LIMIT, wander_ok ? "" : " (FAIL)");
      failures += !mse_ok + !beats_ok + !wander_ok;
    }
  }
  if (mz_model_error_count() != 0 || mz_b2b_channel_errors() != 0) {
    printf("the model refused %d calls and the channel %d\n", mz_model_error_count(),
           mz_b2b_channel_errors());
    failures++;
  }
  printf("%s: %d checks failed\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
