/* Back-to-back model harness */
#include "mz_b2b_harness.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

static uint64_t random_state;

void mz_b2b_seed(unsigned seed) {
  random_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)seed << 32 | seed);
}

/* Draw from xorshift64* and the Box-Muller transform */
double mz_b2b_uniform(void) {
  random_state ^= random_state >> 12;
  random_state ^= random_state << 25;
  random_state ^= random_state >> 27;
  return ((random_state * 2685821657736338717ULL) >> 11) * (1.0 / 9007199254740992.0);
}

double mz_b2b_gaussian(void) {
  double u1 = mz_b2b_uniform();
  double u2 = mz_b2b_uniform();
  if (u1 <= 0.0) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

double mz_b2b_db(double ratio) { return ratio > 0.0 ? 10.0 * log10(ratio) : -999.0; }

/* Load the loop's tables and the test shaper */
int mz_b2b_load_loop(const char *loop, int with_next, int *shaper) {
  char path[512];
  char line[128];
  FILE *file;
  int count = 0;

  snprintf(path, sizeof path, "dv/tests/cases/b2b/%s/echo.mem", loop);
  mz_b2b_table_load(TABLE_ECHO, path);
  snprintf(path, sizeof path, "dv/tests/cases/b2b/%s/channel.mem", loop);
  mz_b2b_table_load(TABLE_CHANNEL, path);
  for (int p = 0; with_next && p < CHANNEL_PAIRS; p++) {
    for (int q = 0; q < CHANNEL_PAIRS; q++) {
      if (p == q) continue;
      snprintf(path, sizeof path, "dv/tests/cases/b2b/%s/next_%d%d.mem", loop, p, q);
      mz_b2b_table_load(TABLE_NEXT + CHANNEL_PAIRS * p + q, path);
    }
  }

  file = fopen("dv/tests/cases/shaper_kaiser.mem", "r");
  if (file == NULL) return -1;
  while (fgets(line, sizeof line, file) != NULL && count < SHAPER_TAPS) {
    if (line[0] == '#' || line[0] == '\n') continue;
    shaper[count] = atoi(line);
    mz_b2b_shaper_tap(count, shaper[count]);
    count++;
  }
  fclose(file);
  return count == SHAPER_TAPS && mz_b2b_channel_errors() == 0 ? 0 : -1;
}

/* State of frame n in the manual bring-up */
int mz_b2b_planned_state(int chip, long n, const long *starts, int count) {
  if (n < starts[0]) return ST_SILENCE;
  if (n < starts[1]) return chip == 0 ? ST_ECHO_TRAIN : ST_FAR_TRAIN;
  if (n < starts[2]) return chip == 0 ? ST_FAR_TRAIN : ST_ECHO_TRAIN;
  if (n < starts[3]) return chip == 0 ? ST_ECHO_TRAIN : ST_FAR_TRAIN;
  if (count < 6 || n < starts[4]) return ST_DUPLEX_TRAIN;
  if (n < starts[5]) return ST_DFE_EXPORT;
  return ST_DATA;
}
