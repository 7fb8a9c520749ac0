/* Symbol flips on the back-to-back wire */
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
#define UNITS_PER_CYCLE 4096
#define UNITS_PER_STEP 768
#define SHAPER_TAPS 96
#define DAC_PERIOD 12
#define MAX_SAMPLES 4096
#define LINE_MAX 128

typedef struct {
  long long nominal_cycle;
  long long change;
} sample_t;

/* DAC sample changes of the far end's flipped symbols on the way to one
   chip, kept per receiving chip and pair */
typedef struct {
  sample_t samples[MAX_SAMPLES];
  int sample_count;
} wire_t;

static int channel[TABLE_STEPS];
static int channel_loaded;
static int shaper[SHAPER_TAPS];
static wire_t wires[CHIPS][PAIRS];
static int flip_errors;

static wire_t *wire_of(int chip, int pair) {
  if (chip < 0 || chip >= CHIPS || pair < 0 || pair >= PAIRS) {
    fprintf(stderr, "mz_b2b_flip: no chip %d pair %d\n", chip, pair);
    flip_errors++;
    return NULL;
  }
  return &wires[chip][pair];
}

/* Read the far-end channel table, the same file the channel model reads */
int mz_b2b_flip_load(const char *path) {
  FILE *file;
  char line[LINE_MAX];
  int count = 0;

  channel_loaded = 0;
  file = fopen(path, "r");
  if (file == NULL) {
    fprintf(stderr, "mz_b2b_flip: cannot open %s\n", path);
    flip_errors++;
    return -1;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    if (line[0] == '#' || line[0] == '\n') continue;
    if (count >= TABLE_STEPS) {
      count++;
      break;
    }
    channel[count++] = atoi(line);
  }
  fclose(file);
  if (count != TABLE_STEPS) {
    fprintf(stderr, "mz_b2b_flip: %s holds %d steps, expected %d\n", path, count, TABLE_STEPS);
    flip_errors++;
    return count;
  }
  channel_loaded = 1;
  memset(wires, 0, sizeof wires);
  return count;
}

void mz_b2b_flip_shaper_tap(int j, int value) {
  if (j < 0 || j >= SHAPER_TAPS) {
    fprintf(stderr, "mz_b2b_flip: no shaper tap %d\n", j);
    flip_errors++;
    return;
  }
  shaper[j] = value;
}

/*
 * Invert one far-end 2-PAM symbol on the way to (chip, pair). first_cycle is
 * the nominal cycle of its first DAC sample, and sign is +1 for +0.5 and -1
 * for -0.5. The shaper gives (h x + 2^9) >> 10 for x = +-2^10, so the
 * inverted symbol moves DAC sample 4k + p by exactly -2 sign h[4k + p].
 */
void mz_b2b_flip_symbol(int chip, int pair, long long first_cycle, int sign) {
  wire_t *wire = wire_of(chip, pair);
  if (wire == NULL) return;
  if (wire->sample_count + SHAPER_TAPS > MAX_SAMPLES) {
    fprintf(stderr, "mz_b2b_flip: more than %d changed samples\n", MAX_SAMPLES);
    flip_errors++;
    return;
  }
  for (int j = 0; j < SHAPER_TAPS; j++) {
    sample_t *sample = &wire->samples[wire->sample_count++];
    sample->nominal_cycle = first_cycle + (long long)DAC_PERIOD * j;
    sample->change = -2LL * (sign >= 0 ? 1 : -1) * shaper[j];
  }
}

/* Change of the far-end sum of an ADC sample of (chip, pair), in the units
   of the channel model's far sum */
long long mz_b2b_flip_far(int chip, int pair, long long nominal_cycle, long long offset) {
  wire_t *wire = wire_of(chip, pair);
  long long t = nominal_cycle * UNITS_PER_CYCLE + offset;
  long long sum = 0;

  if (wire == NULL || !channel_loaded) return 0;
  for (int i = 0; i < wire->sample_count; i++) {
    long long distance = t - wire->samples[i].nominal_cycle * UNITS_PER_CYCLE;
    long long step;
    if (distance < 0) continue;
    step = (distance + UNITS_PER_STEP / 2) / UNITS_PER_STEP;
    if (step >= TABLE_STEPS) continue;
    sum += (long long)channel[step] * wire->samples[i].change;
  }
  return sum;
}

int mz_b2b_flip_errors(void) {
  return flip_errors;
}

#ifdef __cplusplus
}
#endif
