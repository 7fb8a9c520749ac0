/* Musanze-EC model arithmetic primitives */
#ifndef MZ_MODEL_INT_H
#define MZ_MODEL_INT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Arithmetic right shift, also for negative values */
int64_t mz_model_asr64(int64_t value, int shift);

/* Low 12 bits, sign-extended */
int mz_model_wrap12(int64_t value);

/* Low 16 bits, sign-extended */
int mz_model_sext16(int64_t value);

/* Clamp to the 16-bit two's-complement range */
int mz_model_sat16(int64_t value);

/* One bit into the CRC-16 (x^16 + x^12 + x^5 + 1), MSB-first register */
unsigned mz_model_crc16_bit(unsigned crc, unsigned bit);

/* Level of index i at b bits per symbol, Q0.11 */
int mz_model_map_level(unsigned index, int bits);

/* One trellis step on state s3 s2 s1 s0 (bits 3 to 0), returns z1 z0 */
unsigned mz_model_trellis_step(unsigned *state, unsigned u);

/* One training generator step, s(n-1) in bit 0, returns s(n) */
unsigned mz_model_train_step(uint32_t *gen, unsigned e, int role);

/* One DATA scrambler step, c(k-1) in bit 0, returns c(k) */
unsigned mz_model_scramble_bit(uint32_t *scrambler, unsigned d, int role);

/* Branch metric of subset j (0 to 3) for y (Q4.15) at b bits, with the
   uncoded bits t_j of the nearest subset point */
int mz_model_vit_branch(int y, int bits, int subset, unsigned *uncoded);

/* 1 if path metric a is less than b, modulo 2^17 */
int mz_model_vit_less(uint32_t a, uint32_t b);

/* Branch into state next from the predecessor with the given s2: that
   predecessor, the encoder input and the subset */
void mz_model_vit_branch_of(unsigned next, unsigned s2, unsigned *pred,
                            unsigned *input, unsigned *subset);

/* Add-compare-select of the 16 path metrics pm with the branch metrics of
   the four subsets into next, returns the survivor bits (bit s for state s) */
unsigned mz_model_vit_acs(const uint32_t *pm, const int *metric,
                          uint32_t *next);

/* State with the smallest of the 16 metrics, the lowest-numbered on a tie */
int mz_model_vit_best_state(const uint32_t *pm);

/* Tentative decision of the data-mode slicer for y (Q4.15) at b bits, the
   nearest odd multiple of h = 2^(14 - b) */
int mz_model_rx_tentative(int y, int bits);

/* Timing detector m(n) from a(n - 1), y(n), a(n) and y(n - 1), all Q4.15 */
int mz_model_rx_detector(int a_prev, int y, int a, int y_prev);

/* Intermediate values of the NLMS reciprocal */
typedef struct {
  int p;
  uint32_t mn;
  uint32_t s;
  uint32_t t1;
  uint32_t u1;
  uint32_t y1;
  uint32_t t2;
  uint32_t u2;
  uint32_t y2;
} mz_model_recip_steps;

/* Seed table entry i (0 to 63), else -1 */
int mz_model_nlms_seed(int index);

/* y2, Q1.20 reciprocal of the normalized divisor D (1 to 2^24 - 1) */
uint32_t mz_model_nlms_recip(uint32_t divisor, mz_model_recip_steps *steps);

/* g = sat28(mu 2^31 / D) as the reciprocal pipeline forms it */
uint32_t mz_model_nlms_gain(unsigned mu, uint32_t divisor);

/* g = sat28(mu 2^22 / D), the gain of the decision source */
uint32_t mz_model_nlms_gain_filtered(unsigned mu, uint32_t divisor);

/* P(n) from P(n - 1), x(n) and the leak shift */
uint32_t mz_model_nlms_power(uint32_t power, int x, int leak_shift);

/* P(n) from P(n - 1), the mean square of the filtered symbols xf_0(n - 1)
   and xf_1(n - 2) and the leak shift, in the states with the decision
   source */
uint32_t mz_model_nlms_power_filtered(uint32_t power, int xf0, int xf1,
                                      int leak_shift);

/* Step delta, sat24((g err + 2^19) >> 20), err in Q1.18 */
int mz_model_ec_delta(uint32_t gain, int err);

#ifdef __cplusplus
}
#endif

#endif
