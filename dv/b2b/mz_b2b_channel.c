/* Back-to-back loop channel */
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

typedef struct {
  int loaded;
  int taps[TABLE_STEPS];
} table_t;

typedef struct {
  long long first_cycle;
  long long count;
  long long gaps;
  int value[HISTORY];
} source_t;

static table_t tables[TABLES];
static source_t sources[CHIPS][PAIRS];
static int channel_errors;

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

void mz_b2b_channel_reset(void) {
  memset(sources, 0, sizeof sources);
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
  long long step;
  long long m;

  if (source->count == 0 || !table->loaded) return 0;

  /* Skip samples that start after t, where the tables are zero */
  distance = t - (source->first_cycle + DAC_PERIOD * newest) * UNITS_PER_CYCLE;
  while (distance < 0 && newest >= 0) {
    newest--;
    distance += DAC_PERIOD * UNITS_PER_CYCLE;
  }
  step = (distance + UNITS_PER_STEP / 2) / UNITS_PER_STEP;
  for (m = newest; m >= 0 && m > source->count - HISTORY; m--) {
    if (step >= TABLE_STEPS) break;
    sum += (long long)table->taps[step] * source->value[m % HISTORY];
    step += STEPS_PER_DAC;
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
  long long t = nominal_cycle * UNITS_PER_CYCLE + offset;
  *echo = convolve(&sources[chip][pair], &tables[TABLE_ECHO], t);
  *far = convolve(&sources[1 - chip][pair], &tables[TABLE_CHANNEL], t);
  *next = 0;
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
