/* Back-to-back model harness */
#ifndef MZ_B2B_HARNESS_H
#define MZ_B2B_HARNESS_H

/* Loop, channel and NEXT tables of the back-to-back channel */
int mz_b2b_table_load(int id, const char *path);
int mz_b2b_table_symbol_peak(int id);
void mz_b2b_shaper_tap(int j, int value);
void mz_b2b_channel_reset(void);
int mz_b2b_channel_errors(void);
void mz_b2b_dac(int chip, int pair, long long nominal_cycle, int value);
void mz_b2b_adc(int chip, int pair, long long nominal_cycle, long long offset, int with_next,
                long long *echo, long long *far, long long *next);

enum {
  ST_IDLE,
  ST_SILENCE,
  ST_ECHO_TRAIN,
  ST_FAR_TRAIN,
  ST_DUPLEX_TRAIN,
  ST_DFE_EXPORT,
  ST_SWITCHOVER,
  ST_DATA
};

#define SHAPER_TAPS 96
#define CHANNEL_PAIRS 4
#define TABLE_ECHO 0
#define TABLE_CHANNEL 1
#define TABLE_NEXT 2

/* Timing, converter and training figures shared by the model harnesses */
#define CHIPS 2
#define GEARS 4
#define GEAR_LENGTHS 3
#define CYCLES_PER_SYMBOL 48
#define DAC_PERIOD 12
#define ADC_PERIOD 24
#define DAC_START 30
#define ADC_START 10
#define UNITS_PER_SYMBOL 196608
#define TABLE_SHIFT 17
#define ADC_SHIFT 5
#define NOISE_SD 32.0
#define TABLE_ONE 4194304.0
#define FFE_ONE 262144.0
#define FFE_MAX 0x7FFFFF
#define GAIN_ONE 8192.0
#define QUIET 50
#define GUARD 64
#define FFE_START 256
#define DFE_MU 8
#define REFERENCE_TAP 10

void mz_b2b_seed(unsigned seed);
double mz_b2b_uniform(void);
double mz_b2b_gaussian(void);
double mz_b2b_db(double ratio);
int mz_b2b_load_loop(const char *loop, int with_next, int *shaper);
/* starts holds four segment starts, or six with the data bring-up */
int mz_b2b_planned_state(int chip, long n, const long *starts, int count);

#endif
