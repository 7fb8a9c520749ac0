/* Back-to-back full-duplex training of the C model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mz_b2b_harness.h"
#include "mz_model.h"

#define UNITS_PER_WORD 3
#define WORDS_PER_SYMBOL 65536
#define SLICER_ONE 32768.0
#define DG_SCALE (1024.0 * 4194304.0)

/* Plan of b2b_duplex_short and b2b_duplex_medium */
#define WINDOW 2000
#define ERLE_DROP_DB 1.0

static const int gear_mu[GEARS] = {43690, 21845, 10923, 2731};
static const int gear_length = 1536;

typedef struct {
  double echo;
  double rest;
  double error;
  double float_error;
  long count;
} window_sum;

typedef struct {
  int state;
  long since;
  int ffe_on;
  int x;
  int on;
  long long tau;
  int word;
  int held;
  int trained_word;
  int move_low;
  int move_high;
  window_sum training;
  window_sum duplex;
} link_end;

static link_end ends[CHIPS];

static const char *const state_names[] = {"IDLE", "SILENCE", "ECHO_TRAIN", "FAR_TRAIN",
                                          "DUPLEX_TRAIN"};

static void add(window_sum *sum, double echo, double rest, int error, double float_error) {
  sum->echo += echo * echo;
  sum->rest += rest * rest;
  sum->error += (error / SLICER_ONE) * (error / SLICER_ONE);
  sum->float_error += float_error * float_error;
  sum->count++;
}

static void usage(const char *program) {
  fprintf(stderr,
          "usage: %s [-loop short|medium|long] [-seed N] [-seg2 N] [-seg3 N] [-seg4 N]\n"
          "          [-seg5 N] [-kp N] [-ki N] [-no-integrator] [-hold] [-phase WORD]\n",
          program);
  exit(2);
}

int main(int argc, char **argv) {
  const char *loop = "short";
  unsigned seed = 1;
  long segments[4] = {1000, 6000, 6000, 3000};
  int kp = 12;
  int ki = 4;
  int integrator = 1;
  int hold = 0;
  int fixed_word = -1;
  int shaper[SHAPER_TAPS];
  long starts[4];
  long last;
  int gain;
  int ffe_mu;
  int reference;
  double peak;
  double scale;
  int failures = 0;

  /* Read the options */
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-loop") && i + 1 < argc) loop = argv[++i];
    else if (!strcmp(argv[i], "-seed") && i + 1 < argc) seed = (unsigned)atoi(argv[++i]);
    else if (!strcmp(argv[i], "-seg2") && i + 1 < argc) segments[0] = atol(argv[++i]);
    else if (!strcmp(argv[i], "-seg3") && i + 1 < argc) segments[1] = atol(argv[++i]);
    else if (!strcmp(argv[i], "-seg4") && i + 1 < argc) segments[2] = atol(argv[++i]);
    else if (!strcmp(argv[i], "-seg5") && i + 1 < argc) segments[3] = atol(argv[++i]);
    else if (!strcmp(argv[i], "-kp") && i + 1 < argc) kp = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-ki") && i + 1 < argc) ki = atoi(argv[++i]);
    else if (!strcmp(argv[i], "-no-integrator")) integrator = 0;
    else if (!strcmp(argv[i], "-hold")) hold = 1;
    else if (!strcmp(argv[i], "-phase") && i + 1 < argc) fixed_word = atoi(argv[++i]);
    else usage(argv[0]);
  }
  if (segments[0] <= FFE_START) usage(argv[0]);
  for (int i = 1; i < 4; i++) {
    if (segments[i] < WINDOW) usage(argv[0]);
  }
  if (fixed_word >= WORDS_PER_SYMBOL) usage(argv[0]);
  mz_b2b_seed(seed);

  /* Load the loop and the test shaper */
  if (mz_b2b_load_loop(loop, 0, shaper) != 0) {
    printf("FAIL: the tables of the %s loop could not be read\n", loop);
    return 1;
  }
  gain = strcmp(loop, "long") == 0 ? 2 * (int)GAIN_ONE : (int)GAIN_ONE;
  ffe_mu = strcmp(loop, "short") == 0 ? 6 : 2;
  peak = mz_b2b_table_symbol_peak(TABLE_CHANNEL) / TABLE_ONE;
  reference = (int)(1.0 / (gain / GAIN_ONE * peak) * FFE_ONE);
  if (reference > FFE_MAX) reference = FFE_MAX;
  scale = gain / DG_SCALE;
  printf("%s loop without NEXT, seed %u, segments %ld, %ld, %ld and %ld symbols\n", loop, seed,
         segments[0], segments[1], segments[2], segments[3]);
  printf("timing loop KP %d, KI %d, integrator %s, sampling phase %s\n", kp, ki,
         integrator ? "on" : "off",
         fixed_word >= 0 ? "fixed" : hold ? "held from the end of echo training" : "free");

  /* Configure pair 0 of each chip */
  mz_model_init(CHIPS);
  mz_b2b_channel_reset();
  for (int c = 0; c < CHIPS; c++) {
    mz_model_set_role(c, c);
    mz_model_rxd_enable(c, 1);
    for (int j = 0; j < SHAPER_TAPS; j++) {
      mz_model_write_shp(c, 0, j, shaper[j]);
      mz_model_write_shp(c, 1, j, shaper[j]);
    }
    mz_model_rx_set_gain(c, gain);
    for (int i = 0; i < GEARS; i++) mz_model_ec_set_mu_gear(c, i, gear_mu[i]);
    for (int i = 0; i < GEAR_LENGTHS; i++) mz_model_ec_set_gear_len(c, i, gear_length);
    mz_model_rxd_set_ffe(c, REFERENCE_TAP, reference, ffe_mu);
    mz_model_rxd_set_dfe(c, DFE_MU);
    mz_model_rxd_set_timing(c, kp, ki, integrator);
    mz_model_float_reset(c);
    mz_model_float_config(c);
    memset(&ends[c], 0, sizeof ends[c]);
    ends[c].tau = (long long)(mz_b2b_uniform() * UNITS_PER_SYMBOL);
    if (fixed_word >= 0) ends[c].tau = 0;
    ends[c].move_low = WORDS_PER_SYMBOL;
    ends[c].move_high = -WORDS_PER_SYMBOL;
  }

  /* Segments of the bring-up */
  starts[0] = 1 + QUIET;
  for (int i = 1; i < 4; i++) starts[i] = starts[i - 1] + segments[i - 1];
  last = starts[3] + segments[3] - 1;

  for (long n = 1; n <= last; n++) {
    int previous[CHIPS];

    /* Move to the state of frame n */
    for (int c = 0; c < CHIPS; c++) {
      int state = mz_b2b_planned_state(c, n, starts, 4);
      previous[c] = n == 1 ? ST_IDLE : ends[c].state;
      if (state != ends[c].state) {
        ends[c].state = state;
        ends[c].since = n;
        if (c == 0) {
          printf("symbol %ld: master %s, slave %s\n", n, state_names[state],
                 state_names[mz_b2b_planned_state(1, n, starts, 4)]);
        }
      }
      if (state == ST_FAR_TRAIN && n - ends[c].since == FFE_START) ends[c].ffe_on = 1;
    }

    /* Form x(n) from the state of frame n - 1 and send its DAC samples */
    for (int c = 0; c < CHIPS; c++) {
      int dac[4];
      int tx_data;
      mz_model_tx_symbol(c, previous[c], 3, 0, 0, 0, 0, &ends[c].x, &dac[0], &dac[1], &dac[2],
                         &dac[3], &tx_data);
      ends[c].on = mz_model_tx_kind(c) != 0;
      for (int i = 0; i < 4; i++) {
        mz_b2b_dac(c, 0, (long long)CYCLES_PER_SYMBOL * n + DAC_PERIOD * i + DAC_START, dac[i]);
      }
    }

    /* Receive symbol n from the ADC samples taken in frame n - 1 */
    for (int c = 0; c < CHIPS; c++) {
      link_end *end = &ends[c];
      long trained = c == 0 ? starts[3] : starts[2];
      int guard = end->state != ST_SILENCE && n - end->since < GUARD;
      int samples[2];
      long long echo0 = 0;
      long long far0 = 0;
      int out[14];
      int z, y, a, e, xf0, xf1, theta, integral, rx_data;
      double float_y, float_e;

      for (int i = 0; i < 2; i++) {
        long long echo, far, next, value;
        long long nominal = (long long)CYCLES_PER_SYMBOL * (n - 1) + ADC_START + ADC_PERIOD * i;
        mz_b2b_adc(c, 0, nominal, end->tau + (long long)UNITS_PER_WORD * end->word, 0, &echo, &far,
                   &next);
        value = ((echo + far) >> TABLE_SHIFT) + llround(NOISE_SD * mz_b2b_gaussian());
        value = (value + (1 << (ADC_SHIFT - 1))) >> ADC_SHIFT;
        samples[i] = value > 32767 ? 32767 : value < -32768 ? -32768 : (int)value;
        echo0 = echo;
        far0 = far;
      }

      mz_model_rx_symbol(c, end->state, samples[0], samples[1], 1, 0, guard, 0, &out[0], &out[1],
                         &out[2], &out[3], &out[4], &out[5], &out[6], &out[7], &out[8], &out[9],
                         &out[10], &out[11], &out[12], &out[13]);
      mz_model_rxd_symbol(c, end->ffe_on, 0, 0, 3, &z, &y, &a, &e, &xf0, &xf1, &theta, &integral,
                          &rx_data);
      mz_model_float_symbol(c, end->state, samples[0], samples[1], 1, end->x, end->on, guard,
                            end->ffe_on, 3, 0, &float_y, &float_e);

      /* Follow the phase word unless it is fixed or held */
      if (fixed_word >= 0) {
        end->word = fixed_word;
      } else if (!(hold && n >= trained)) {
        end->word = (int)(((unsigned)theta >> 16) & 0xFFFFu);
      }

      /* Measure residual_0 against its echo and the rest of its sample */
      if (n >= trained - WINDOW && n < trained) {
        add(&end->training, echo0 * scale, out[2] - far0 * scale, e, float_e);
      }
      if (n > last - WINDOW) add(&end->duplex, echo0 * scale, out[2] - far0 * scale, e, float_e);
      if (n == trained - 1) end->trained_word = end->word;
      if (n >= trained) {
        int move = (int16_t)(end->word - end->trained_word);
        if (move < end->move_low) end->move_low = move;
        if (move > end->move_high) end->move_high = move;
      }
    }
  }

  /* Report and check every end */
  for (int c = 0; c < CHIPS; c++) {
    link_end *end = &ends[c];
    double training = mz_b2b_db(end->training.echo / end->training.rest);
    double duplex = mz_b2b_db(end->duplex.echo / end->duplex.rest);
    int ok = duplex >= training - ERLE_DROP_DB;
    long long phase = (end->tau / UNITS_PER_WORD + end->word) % WORDS_PER_SYMBOL;

    printf("%s: ERLE %.2f dB at the end of echo training, %.2f dB in DUPLEX_TRAIN%s\n",
           c ? "slave" : "master", training, duplex, ok ? "" : " (FAIL, limit 1 dB below)");
    printf("%s: DUPLEX_TRAIN slicer MSE %.2f dB, float model %.2f dB\n", c ? "slave" : "master",
           mz_b2b_db(end->duplex.error / end->duplex.count),
           mz_b2b_db(end->duplex.float_error / end->duplex.count));
    printf("%s: phase word moved %d to %d after echo training, sampling phase %lld\n",
           c ? "slave" : "master", end->move_low, end->move_high, phase);
    failures += !ok;
  }
  if (mz_model_error_count() != 0 || mz_b2b_channel_errors() != 0) {
    printf("the model refused %d calls and the channel %d\n", mz_model_error_count(),
           mz_b2b_channel_errors());
    failures++;
  }
  printf("%s: %d checks failed\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
