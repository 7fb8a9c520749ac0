/* Back-to-back loop channel */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Keep C linkage where a C++ compiler builds this file for the DPI */
#ifdef __cplusplus
extern "C" {
#endif

#define CHIPS 2
#define PAIRS 4
#define TABLE_STEPS (400 * 256)
#define STEPS_PER_DAC 64
#define UNITS_PER_CYCLE 4096
#define UNITS_PER_STEP 768
#define DAC_PERIOD 12
#define HISTORY 2048
#define TABLE_ECHO 0
#define TABLE_CHANNEL 1
#define TABLE_NEXT 2
#define TABLES (TABLE_NEXT + PAIRS * PAIRS)
#define LINE_MAX 128
#define UNITS_PER_WORD 3
#define CYCLES_PER_SYMBOL 48
#define WORD_RANGE 65536
#define CAUSAL_FRACTION 1024

typedef struct {
  int loaded;
  int peak;
  int taps[TABLE_STEPS];
} table_t;

typedef struct {
  long long first_cycle;
  long long count;
  long long gaps;
  int value[HISTORY];
  long long time[HISTORY];
} source_t;

/* A chip's clock: its offset, and the PLL's phase in words from cycle0 on */
typedef struct {
  double ppm;
  int shift;
  int held;
  int started;
  int following;
  int ref_pair;
  int word;
  double error;
  double phase0;
  double rate;
  long long cycle0;
} chip_clock_t;

static table_t tables[TABLES];
static source_t sources[CHIPS][PAIRS];
static chip_clock_t clocks[CHIPS];
static int channel_errors;
static long long causal_misses;

static table_t *table_of(int id) {
  if (id < 0 || id >= TABLES) {
    fprintf(stderr, "mz_b2b_channel: no table %d\n", id);
    channel_errors++;
    return NULL;
  }
  return &tables[id];
}

/* Read one table of TABLE_STEPS signed values; returns the count read */
int mz_b2b_table_load(int id, const char *path) {
  table_t *table = table_of(id);
  FILE *file;
  char line[LINE_MAX];
  int count = 0;

  if (table == NULL) return -1;
  table->loaded = 0;
  file = fopen(path, "r");
  if (file == NULL) {
    fprintf(stderr, "mz_b2b_channel: cannot open %s\n", path);
    channel_errors++;
    return -1;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    if (line[0] == '#' || line[0] == '\n') continue;
    if (count >= TABLE_STEPS) {
      count++;
      break;
    }
    table->taps[count++] = atoi(line);
  }
  fclose(file);
  if (count != TABLE_STEPS) {
    fprintf(stderr, "mz_b2b_channel: %s holds %d steps, expected %d\n", path, count,
            TABLE_STEPS);
    channel_errors++;
    return count;
  }
  table->loaded = 1;
  table->peak = 0;
  for (int i = 0; i < TABLE_STEPS; i++) {
    if (abs(table->taps[i]) > table->peak) table->peak = abs(table->taps[i]);
  }
  return count;
}

/* Largest magnitude of a table before the given step, to show causality */
int mz_b2b_table_peak_before(int id, int step) {
  table_t *table = table_of(id);
  int peak = 0;
  if (table == NULL) return -1;
  for (int i = 0; i < step && i < TABLE_STEPS; i++) {
    int magnitude = abs(table->taps[i]);
    if (magnitude > peak) peak = magnitude;
  }
  return peak;
}

/* Clear the samples and the PLLs, and keep each chip's offset */
void mz_b2b_channel_reset(void) {
  memset(sources, 0, sizeof sources);
  for (int c = 0; c < CHIPS; c++) {
    double ppm = clocks[c].ppm;
    int shift = clocks[c].shift;
    memset(&clocks[c], 0, sizeof clocks[c]);
    clocks[c].ppm = ppm;
    clocks[c].shift = shift;
  }
  causal_misses = 0;
}

static chip_clock_t *clock_of(int chip) {
  if (chip < 0 || chip >= CHIPS) {
    fprintf(stderr, "mz_b2b_channel: no chip %d\n", chip);
    channel_errors++;
    return NULL;
  }
  return &clocks[chip];
}

/* Offset of a chip's free-running clock against the master's, in ppm, and
   the PLL's gain as a shift */
void mz_b2b_clock_offset(int chip, double ppm, int shift) {
  chip_clock_t *clock = clock_of(chip);
  if (clock == NULL) return;
  if (shift < 0 || shift > 20) {
    fprintf(stderr, "mz_b2b_channel: PLL shift %d not 0 to 20\n", shift);
    channel_errors++;
    return;
  }
  clock->ppm = ppm;
  clock->shift = shift;
}

static double pll_phase(const chip_clock_t *clock, long long cycle) {
  return clock->phase0 + clock->rate * (double)(cycle - clock->cycle0);
}

/* Time of a chip's cycle in units of T / 196608 */
static long long clock_time(int chip, long long cycle) {
  const chip_clock_t *clock = &clocks[chip];
  double nominal = (double)cycle * UNITS_PER_CYCLE;
  return llround(nominal / (1.0 + clock->ppm * 1e-6) +
                 UNITS_PER_WORD * pll_phase(clock, cycle));
}

/*
 * PLL step in slot 46 of a frame, with the reference pair's word and the hold.
 * Words move the error only while the PLL follows the same pair, so a change
 * of reference or a hold takes the next word as the new starting point. The
 * first word after the first hold is taken against half a symbol instead,
 * because a loop starts its word from zero, at the wrap, and its siblings
 * settle near it. A slave shows the hold until its first reference is usable.
 */
void mz_b2b_pll_frame(int chip, long long cycle, int ref_pair, int word, int hold) {
  chip_clock_t *clock = clock_of(chip);
  int change;
  if (clock == NULL) return;

  /* Fold the phase so far into the new start */
  clock->phase0 = pll_phase(clock, cycle);
  clock->cycle0 = cycle;

  /* Add the wrapped change of the word to the error */
  if (hold) {
    clock->following = 0;
    clock->held = 1;
  } else if (clock->held && !clock->started) {
    change = (word - WORD_RANGE / 2) & (WORD_RANGE - 1);
    if (change >= WORD_RANGE / 2) change -= WORD_RANGE;
    clock->error = change;
    clock->started = 1;
    clock->following = 1;
  } else if (!clock->following || ref_pair != clock->ref_pair) {
    clock->following = 1;
  } else {
    change = (word - clock->word) & (WORD_RANGE - 1);
    if (change >= WORD_RANGE / 2) change -= WORD_RANGE;
    clock->error += change;
  }
  clock->ref_pair = ref_pair;
  clock->word = word;

  /* Spread E 2^-shift words per symbol over the cycles */
  clock->rate = clock->error / (double)(1 << clock->shift) / CYCLES_PER_SYMBOL;
}

double mz_b2b_pll_error(int chip) {
  chip_clock_t *clock = clock_of(chip);
  return clock == NULL ? 0.0 : clock->error;
}

/* Time of a chip's cycle against the master's clock, in words */
double mz_b2b_clock_shift(int chip, long long cycle) {
  if (clock_of(chip) == NULL) return 0.0;
  return (double)(clock_time(chip, cycle) - cycle * UNITS_PER_CYCLE) / UNITS_PER_WORD;
}

long long mz_b2b_causal_misses(void) {
  return causal_misses;
}

/* DAC sample shown after a strobe whose nominal cycle is given */
void mz_b2b_dac(int chip, int pair, long long nominal_cycle, int value) {
  source_t *source = &sources[chip][pair];
  if (source->count == 0) {
    source->first_cycle = nominal_cycle;
  } else if (nominal_cycle != source->first_cycle + DAC_PERIOD * source->count) {
    source->gaps++;
  }
  source->value[source->count % HISTORY] = value;
  source->time[source->count % HISTORY] = clock_time(chip, nominal_cycle);
  source->count++;
}

long long mz_b2b_dac_gaps(int chip, int pair) {
  return sources[chip][pair].gaps;
}

/* One source through one table at time t, in units of T / 196608 */
static long long convolve(const source_t *source, const table_t *table, long long t) {
  long long newest = source->count - 1;
  long long sum = 0;
  long long distance;
  long long m;

  if (source->count == 0 || !table->loaded) return 0;

  /* Count a time at which a sample not yet shown would meet the response
     above 2^-10 of its peak */
  distance = t - source->time[newest % HISTORY] - DAC_PERIOD * UNITS_PER_CYCLE;
  for (; distance >= 0; distance -= DAC_PERIOD * UNITS_PER_CYCLE) {
    long long step = (distance + UNITS_PER_STEP / 2) / UNITS_PER_STEP;
    if (step < TABLE_STEPS &&
        (long long)abs(table->taps[step]) * CAUSAL_FRACTION > table->peak) {
      causal_misses++;
      break;
    }
  }

  /* Skip samples that start after t, where the tables are zero */
  for (m = newest; m >= 0 && m > source->count - HISTORY; m--) {
    long long step;
    distance = t - source->time[m % HISTORY];
    if (distance < 0) continue;
    step = (distance + UNITS_PER_STEP / 2) / UNITS_PER_STEP;
    if (step >= TABLE_STEPS) break;
    sum += (long long)table->taps[step] * source->value[m % HISTORY];
  }
  return sum;
}

/*
 * Sums of one ADC sample of (chip, pair), taken at nominal_cycle plus offset
 * units of T / 196608: the own echo, the far end through the channel table,
 * and the three siblings through the NEXT tables. Each sum is in table units
 * times DAC units (Q1.22 x Q0.15).
 */
void mz_b2b_adc(int chip, int pair, long long nominal_cycle, long long offset, int with_next,
                long long *echo, long long *far, long long *next) {
  long long t;
  *echo = 0;
  *far = 0;
  *next = 0;
  if (clock_of(chip) == NULL) return;
  t = clock_time(chip, nominal_cycle) + offset;
  *echo = convolve(&sources[chip][pair], &tables[TABLE_ECHO], t);
  *far = convolve(&sources[1 - chip][pair], &tables[TABLE_CHANNEL], t);
  if (!with_next) return;
  for (int q = 0; q < PAIRS; q++) {
    if (q == pair) continue;
    *next += convolve(&sources[chip][q], &tables[TABLE_NEXT + PAIRS * pair + q], t);
  }
}

int mz_b2b_channel_errors(void) {
  return channel_errors;
}

#define SHAPER_TAPS 96
#define SHAPER_ONE 16384

static int shaper[SHAPER_TAPS];

/* Shaper tap j, Q1.14, in DAC sample order */
void mz_b2b_shaper_tap(int j, int value) {
  if (j < 0 || j >= SHAPER_TAPS) {
    fprintf(stderr, "mz_b2b_channel: no shaper tap %d\n", j);
    channel_errors++;
    return;
  }
  shaper[j] = value;
}

/* Largest response of a table to one symbol of 1.0 through the shaper, over
   every sampling step, in table units */
int mz_b2b_table_symbol_peak(int id) {
  table_t *table = table_of(id);
  long long peak = 0;
  if (table == NULL) return -1;
  for (int step = 0; step < TABLE_STEPS; step++) {
    long long sum = 0;
    for (int j = 0; j < SHAPER_TAPS && step - STEPS_PER_DAC * j >= 0; j++) {
      sum += (long long)shaper[j] * table->taps[step - STEPS_PER_DAC * j];
    }
    sum /= SHAPER_ONE;
    if (llabs(sum) > peak) peak = llabs(sum);
  }
  return (int)peak;
}

#ifdef __cplusplus
}
#endif
