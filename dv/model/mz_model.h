/* Musanze-EC fixed-point reference model, DPI-C interface */
#ifndef MZ_MODEL_H
#define MZ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Model state of every pair to its reset values */
void mz_model_init(int num_pairs);

/* One pair back to its reset values (global or pair reset) */
void mz_model_pair_reset(int pair);

/* Chip role in force for the pair: 0 master, 1 slave */
void mz_model_set_role(int pair, int role);

/* Coefficient writes, in force from the next symbol formed or shaped */
void mz_model_write_shp(int pair, int bank, int tap, int value);
void mz_model_write_pre_stage(int pair, int tap, int value);
void mz_model_write_export(int pair, int tap, int value);
/* Shaper taps are j = 0 to 95, precoder and export taps k = 1 to 64 */

/* Copy the precoder staging bank into the active bank */
void mz_model_pre_load(int pair);

/*
 * Symbol n of one pair.
 *   state      pair state in frame n-1, when x(n) is formed (STATUS encoding)
 *   tx_bits    transmit bits per symbol in force for symbol n
 *   export_ack acknowledge input, used when an export frame starts
 *   beat_valid 1 if a payload beat was accepted for symbol n
 *   beat       that beat
 *   shp_bank   shaper bank in use in frame n
 * Returns x(n) and the four DAC samples of symbol n (phase 0 first), and
 * whether symbol n is a transmit DATA symbol.
 */
void mz_model_tx_symbol(int pair, int state, int tx_bits, int export_ack,
                        int beat_valid, int beat, int shp_bank, int *x,
                        int *dac0, int *dac1, int *dac2, int *dac3,
                        int *tx_data);

/* Kinds of transmitted symbol */
#define MZ_MODEL_KIND_ZERO 0
#define MZ_MODEL_KIND_TRAIN 1
#define MZ_MODEL_KIND_EXPORT 2
#define MZ_MODEL_KIND_MARKER 3
#define MZ_MODEL_KIND_DATA 4

/* Kind of the last symbol returned for the pair */
int mz_model_tx_kind(int pair);

/* Bit position of that symbol in its export frame (0 to 1079), else -1 */
int mz_model_export_pos(int pair);

/* Position of that symbol in the marker (0 to 127), else -1 */
int mz_model_marker_pos(int pair);

/* Transmit DATA symbol index of that symbol, else -1 */
int mz_model_tx_data_index(int pair);

/* Level a(n) of that symbol before precoding, 0 unless DATA */
int mz_model_tx_level(int pair);

/* Header byte of the export frame in progress */
int mz_model_export_header(int pair);

/* CRC register of that frame, final once bit 1064 is reached */
int mz_model_export_crc(int pair);

/*
 * Receive side of one pair: front end, echo canceller pass and NLMS step
 * control. Pass n runs in frame n, d_1(n) is drained in slot 8 and d_0(n)
 * in slot 20 of frame n, and pass n produces echo_0(n) and echo_1(n + 1).
 *
 * Call order. For each symbol n of a running pair, call mz_model_tx_symbol
 * for n first and mz_model_rx_symbol for n next, before the transmit call
 * for n + 1. The receive call takes x(n) and the transmitter's on flag
 * (symbol kind not ZERO) from the transmit call. Make no receive call for a
 * frame in which the pair is in reset at any time (the clearing frame, and
 * the frame of a PAIR_CMD.RESET request). mz_model_pair_reset stands for the
 * clearing pass, so the first receive call after it is the first pass that
 * runs. A call out of this order is refused and counted.
 *
 * Inputs, all of frame n:
 *   state        pair state in frame n (STATUS encoding)
 *   d1, d0       samples drained in slots 8 and 20, d_1(n) and d_0(n)
 *   adc_started  1 if the ADC FIFO is started in frame n (else s is zero
 *                and the DC estimate holds)
 *   e            slicer error e(n), Q0.15, used only by the decision source
 *   guard        1 if symbol n is in a segment guard
 *   snap_ec      1 if a snapshot of the echo coefficients is in force in
 *                frame n, which holds the updates of pass n
 * Outputs:
 *   echo0, echo1 echo_0(n) and echo_1(n + 1), both formed by pass n
 *   res0, res1   residual_0(n) and residual_1(n); residual_1(n) uses
 *                echo_1(n) of pass n - 1
 *   dg0, dg1     gained samples dg_0(n) and dg_1(n)
 *   delta0/1     delta_0(n - 1) and delta_1(n - 1), the delta registers
 *                that pass n uses (loaded in slots 1 and 25 of frame n);
 *                zero if symbol n - 1 has no error source, where the design
 *                leaves the register value open
 *   g            g(n), written at the end of slot 20 of frame n
 *   p            P(n), bit pattern of the unsigned Q1.31 value, LSB 2^-22
 *                in a state with the decision source
 *   products     products of pass n (768)
 *   updates      updates written by pass n (768, 0, or fewer by the
 *                coefficients replaced by writes)
 *   acc_sat      halves of pass n that saturated (0 to 2)
 *   coef_sat     coefficient updates of pass n that saturated
 * The counts of pass n are those loaded at the end of slot 4 of frame n + 1.
 */
void mz_model_rx_symbol(int pair, int state, int d1, int d0, int adc_started,
                        int e, int guard, int snap_ec, int *echo0,
                        int *echo1, int *res0, int *res1, int *dg0, int *dg1,
                        int *delta0, int *delta1, int *g, int *p,
                        int *products, int *updates, int *acc_sat,
                        int *coef_sat);

/*
 * Register values of the adaptive units, as in force. Each setting is used
 * from the next mz_model_rx_symbol call of the pair, so call the setter
 * before the call of the first frame in which the value is in force (for a
 * staged register, the frame after its commit). The values keep through
 * mz_model_pair_reset and take their reset values in mz_model_init.
 *   leak_shift   NLMS_LEAK.LEAK_SHIFT, 6 to 8
 *   eps          NLMS_EPS, 1 to 65535
 *   mu           NLMS_MU_TRACK and NLMS_MU_GEAR0 to 3, 0 to 65535
 *   length       NLMS_GEAR_LEN0 to 2 (gear 0 to 2), 0 to 2^20 - 1
 *   freeze       EC_CTRL.FREEZE in force at the start of frame n holds pass n
 *   gain         RX_GAIN, 0 to 65535
 *   shift        RX_DC.DC_SHIFT, 8 to 24
 */
void mz_model_ec_set_leak(int pair, int leak_shift);
void mz_model_ec_set_eps(int pair, int eps);
void mz_model_ec_set_mu_track(int pair, int mu);
void mz_model_ec_set_mu_gear(int pair, int gear, int mu);
void mz_model_ec_set_gear_len(int pair, int gear, int length);
void mz_model_ec_set_freeze(int pair, int freeze);
void mz_model_rx_set_gain(int pair, int gain);
void mz_model_rx_set_dc_shift(int pair, int shift);

/*
 * Equalizer tap j (0 to 31, Q5.18) of the set that forms z(n), with the
 * reference tap at RX_FFE_REF.VALUE. Set the taps of frame n before the
 * receive call for n, which forms xf_0(n) and xf_1(n) from them.
 */
void mz_model_ec_set_ffe(int pair, int tap, int value);

/* xf_q(n) of the last receive call, q = phase */
int mz_model_ec_xf(int pair, int phase);

/*
 * Echo coefficient window, phase q (0 or 1) and tap k (0 to 383, or to
 * 24 x lanes - 1 in a reduced unit, see mz_model_ec_unit_config).
 * mz_model_ec_read returns the coefficient that the next pass reads, which
 * is what an access served by that pass returns. mz_model_ec_write takes
 * the low 26 bits of the word and replaces the write-back of the next pass:
 * that pass filters with the old value and drops and does not count the
 * update of that coefficient. So for an access served by pass n, call
 * either one between the receive calls for n - 1 and n.
 */
int mz_model_ec_read(int pair, int phase, int tap);
void mz_model_ec_write(int pair, int phase, int tap, int value);

/*
 * Word row (0 to 47) of RAM macro i (0 to 26) after the last pass, with
 * row bits 32i + 31 to 32i. Rows 43 to 47 of pass n are written in slots 0
 * to 4 of frame n + 1.
 */
int mz_model_ec_ram_word(int pair, int macro, int row);

/*
 * EC_STATUS as loaded after the last pass n: GEAR of the mu that pass n
 * used, mu(n - 1) (0 unless frame n - 1 is ECHO_TRAIN), DECISION (symbol
 * n - 1 has the decision source), UPDATING (pass n wrote updates) and
 * TX_ON = F(n).
 */
int mz_model_ec_status(int pair);

/* EC_PROD_TOTAL, EC_UPD_TOTAL, CNT_EC_ACC_SAT and CNT_EC_COEF_SAT after the
   last pass, wrapping at 2^32 */
void mz_model_ec_totals(int pair, int *prod_total, int *upd_total,
                        int *acc_sat_total, int *coef_sat_total);

/* PAIR_CMD.CLEAR_COUNTERS for the four counters above */
void mz_model_ec_clear_counters(int pair);

/*
 * Echo canceller alone, for a unit testbench. mz_model_ec_unit_config sets
 * the lanes of the pair's rows (1 to 16, so each phase has 24 x lanes taps
 * at window index 24 x lanes x q + k), clears the pair's echo state, and
 * keeps through mz_model_pair_reset. The coefficient window and RAM rows above
 * follow the lane count.
 *
 * mz_model_ec_unit_pass runs pass n, which starts at the boundary of frame
 * n. Inputs:
 *   x            x(n), 12 bits
 *   xf0, xf1     xf_0(n - 1) and xf_1(n - 2)
 *   delta0/1     the delta registers loaded in slots 1 and 25 of frame n
 *   update       update flag of the load in slot 1 of frame n
 *   decision     1 for the decision source (the update multiplies the
 *                shifted xf), 0 for the residual source (x_old)
 *   snap         snapshot hold sampled in slot 0 of frame n
 *   clearing     1 for the clearing pass, which zeroes the pair's rows and
 *                returns zeros; the other inputs are then not used
 * Outputs:
 *   echo0, echo1 echo_0(n) and echo_1(n + 1)
 *   products     products of pass n (48 x lanes, 0 for the clearing pass)
 *   updates      updates written by pass n
 *   acc_sat      the phase-0 half of pass n plus the phase-1 half of pass
 *                n - 1 that saturated (0 to 2), as counted in slot 4 of
 *                frame n + 1; a pass after the clearing pass adds 0 for
 *                n - 1
 *   coef_sat     coefficient updates of pass n that saturated
 * Window writes and reads for pass n are made before the call, as for
 * mz_model_rx_symbol. Do not mix the two kinds of call on one pair.
 *
 * mz_model_ec_unit_rails gives, for the last pass of either kind, how many
 * coefficient updates, lane additions and estimates ran into the top and
 * the bottom rail.
 */
void mz_model_ec_unit_config(int pair, int lanes);
void mz_model_ec_unit_pass(int pair, int x, int xf0, int xf1, int delta0,
                           int delta1, int update, int decision, int snap,
                           int clearing, int *echo0, int *echo1,
                           int *products, int *updates, int *acc_sat,
                           int *coef_sat);
void mz_model_ec_unit_rails(int pair, int *coef_high, int *coef_low,
                            int *acc_high, int *acc_low, int *echo_high,
                            int *echo_low);

/*
 * Trellis decoder of the receiver in DATA. mz_model_vit_reset clears the
 * decoder and discards the symbols not yet released, as the clear of data
 * mode does; a pair reset does the same. mz_model_vit_symbol takes one
 * receive DATA symbol:
 *   y            slicer input y(n), 20 bits Q4.15
 *   bits         receive rate b of symbol n (3 to 6)
 *   first        1 for receive DATA symbol 0, which starts a new stream
 *   far_master   1 if the far end is the master (descrambler tap 18, else 5)
 * Outputs:
 *   beat_valid   1 if the traceback of symbol n releases symbol n - 47
 *   beat         its descrambled bits, bit i of the beat is d of bit i
 *   beat_bits    its own rate b
 *   growth       (PM_best(n) - PM_best(n - 1)) mod 2^17, 0 before symbol 0
 * mz_model_vit_metric and mz_model_vit_best give the path metric of a state
 * and the best state after the last symbol, and mz_model_vit_ties how many
 * states took a tied add-compare-select and how many states tied with the
 * best metric in that symbol.
 */
void mz_model_vit_reset(int pair);
void mz_model_vit_symbol(int pair, int y, int bits, int first, int far_master,
                         int *beat_valid, int *beat, int *beat_bits,
                         int *growth);
int mz_model_vit_metric(int pair, int state);
int mz_model_vit_best(int pair);
void mz_model_vit_ties(int pair, int *acs_ties, int *best_ties);

/*
 * Sequencer and monitors of one pair. Call mz_model_seq_symbol once for
 * each symbol n of a running pair, after the receive call for n, at the
 * boundary that ends frame n. mz_model_pair_reset clears the pair's
 * sequencer, monitors and counts, and the first running frame after it is
 * IDLE.
 *
 * mz_model_seq_set takes the value in force of one register, by its offset
 * in the pair window: SEQ_CTRL, RX_FFE_CTRL (START), MON_CTRL and SEQ_QUIET
 * to SEQ_LOS_COUNT. Set a value in force from frame n + 1 after the call
 * for n. The values keep through mz_model_pair_reset.
 *
 * mz_model_seq_guard gives the guard flag of the symbol of the frame in
 * progress, for the receive call of that symbol.
 *
 * Inputs of mz_model_seq_symbol, all of symbol n:
 *   role         CHIP_CTRL.ROLE in force in frame n
 *   manual       MODE.MANUAL in force in frame n
 *   manual_next  MODE.MANUAL in force in frame n + 1
 *   forced       MODE.STATE if a commit at this boundary sets the state,
 *                else -1
 *   dg0, res0    dg_0(n) and residual_0(n), Q1.18
 *   e            e(n), Q0.15, 0 where the receiver gives no error
 *   growth_valid, growth  best-metric growth of receive DATA symbol n - 1,
 *                which the decision unit gives after the update of frame n - 1.
 *                The caller keeps it for one frame. It is ignored in the
 *                first data-mode frame and outside data mode.
 *   rx_data      1 if the receiver is in data mode for symbol n
 *   hold_far, far_ack, far_marker, ack_sent  EXPORT_STATUS flags after
 *                symbol n
 *   tx_data      1 if the transmitter sent a DATA symbol in frame n
 * Frame n counts as in data mode for the growth monitor when rx_data is
 * set, or when far_marker is set in DFE_EXPORT or SWITCHOVER (RX_DATA reads
 * set from slot 42 of the marker's frame). The first such frame clears
 * MON_PM_GROWTH.
 * Outputs: the state of frame n + 1 and the events of this boundary
 * (MZ_MODEL_SEQ_*). The monitors hold their values after the update at the
 * end of slot 44 of frame n; SEQ_STATUS (ENERGY from those monitors) and
 * SEQ_COUNT are those of frame n + 1.
 */
#define MZ_MODEL_SEQ_FAIL 1
#define MZ_MODEL_SEQ_SIGNAL_LOST 2
#define MZ_MODEL_SEQ_EXPORT_ENTRY 4
#define MZ_MODEL_SEQ_SWITCH_ENTRY 8

#define MZ_MODEL_MON_PWR_D 0
#define MZ_MODEL_MON_PWR_R 1
#define MZ_MODEL_MON_PWR_E 2
#define MZ_MODEL_MON_PWR_ED 3
#define MZ_MODEL_MON_PM_GROWTH 4

void mz_model_seq_set(int pair, int offset, unsigned value);
int mz_model_seq_guard(int pair);
void mz_model_seq_symbol(int pair, int role, int manual, int manual_next,
                         int forced, int dg0, int res0, int e,
                         int growth_valid, int growth, int rx_data,
                         int hold_far, int far_ack, int far_marker,
                         int ack_sent, int tx_data, int *next_state,
                         int *events);
int mz_model_seq_status(int pair);
int mz_model_seq_count(int pair);
int mz_model_seq_monitor(int pair, int which);
int mz_model_seq_state(int pair);

/*
 * Equalizer, timing loop and decision unit of the receiver.
 *
 * Call order. With mz_model_rxd_enable set for a pair, every
 * mz_model_rx_symbol call for symbol n is followed by one
 * mz_model_rxd_symbol call for n, before the transmit call for n + 1. The
 * receive call then ignores its e argument and forms neither the
 * decision-source deltas nor xf_0(n) and xf_1(n). The decision call does
 * both with e(n) of its own slicer, so pass n + 1 updates the echo
 * coefficients with e(n) as the echo canceller specification gives it. The
 * decision call takes the state, guard and residuals of symbol n from the
 * receive call. Without the enable, both calls behave as before and the
 * decision call is refused. The enable keeps through mz_model_pair_reset and
 * is cleared by mz_model_init.
 *
 * Inputs of mz_model_rxd_symbol, all of frame n:
 *   ffe_on     SEQ_STATUS.FFE_ON for symbol n (the equalizer is started)
 *   snap_ffe   1 if a snapshot of the equalizer is in force in frame n,
 *              which holds the equalizer update with e(n - 1)
 *   snap_dfe   the same for the feedback equalizer
 *   rx_bits    RATE.RX_BITS in force for symbol n (3 to 6), used only for
 *              a receive DATA symbol
 * Outputs of symbol n:
 *   z, y, a    z(n), y(n) and a(n), Q4.15
 *   e          e(n), Q0.15
 *   xf0, xf1   xf_0(n) and xf_1(n)
 *   theta      Theta(n), bit pattern of the unsigned 32-bit value; bits 31:16
 *              are pll_phase_o from slot 45 of frame n
 *   integ      I(n)
 *   rx_data    1 if symbol n is a receive DATA symbol (data mode)
 * The update with e(n - 1) of both equalizers is applied at the start of
 * the call for n, so the taps read after the call for n are those that form
 * z(n) and y(n), which a window read in slots 11 to 47 of frame n returns.
 */
void mz_model_rxd_enable(int pair, int enable);
void mz_model_rxd_symbol(int pair, int ffe_on, int snap_ffe, int snap_dfe,
                         int rx_bits, int *z, int *y, int *a, int *e,
                         int *xf0, int *xf1, int *theta, int *integ,
                         int *rx_data);

/*
 * Register values of the receiver, as in force, used from the next
 * mz_model_rxd_symbol call. They keep through mz_model_pair_reset and take
 * their reset values in mz_model_init.
 *   ref_tap    RX_FFE_CTRL.REF_TAP, 0 to 31
 *   ref_value  RX_FFE_REF.VALUE, 24 bits Q5.18
 *   mu_shift   RX_FFE_CTRL.MU_SHIFT (2 to 24), RX_DFE_CTRL.MU_SHIFT (6 to 20)
 *   kp, ki     RX_TIMING.KP and KI, 0 to 16
 *   i_en       RX_TIMING.I_EN
 * The far end's role is the opposite of the role set by mz_model_set_role.
 */
void mz_model_rxd_set_ffe(int pair, int ref_tap, int ref_value,
                          int mu_shift);
void mz_model_rxd_set_dfe(int pair, int mu_shift);
void mz_model_rxd_set_timing(int pair, int kp, int ki, int i_en);

/*
 * Whether the pair is on pll_ref_pair_o in slot 42 of the next
 * mz_model_rxd_symbol call. Only the reference runs its integrator. A pair
 * counts as the reference until it is told otherwise, and the setting keeps
 * like the registers above.
 */
void mz_model_rxd_set_reference(int pair, int reference);

/*
 * Results of the last decision call beside the datapath values.
 * mz_model_rxd_data_index gives the receive DATA symbol index of symbol n,
 * or -1 outside data mode (RX_DATA_INDEX reads one more from the edge that
 * ends slot 39, and zero outside data mode). Indices past 2^31 come back
 * negative, as DPI carries them.
 *
 * mz_model_rxd_beat gives the beat that enters the receive FIFO at the edge
 * that ends slot 45 of frame n, from the traceback of symbol n - 1 (symbol
 * n - 48 decoded), with its bit count. None is given in a frame that is not
 * in data mode, because leaving data mode discards it.
 *
 * mz_model_rxd_growth returns 1 for a receive DATA symbol and gives the
 * best-metric growth of symbol n (event_o.growth_valid).
 *
 * mz_model_rxd_pre_wr returns 1 if symbol n completes a coefficient that
 * the deframer writes into the precoder staging bank, with its tap (1 to
 * 64) and value.
 *
 * mz_model_rxd_events gives the export-frame events of symbol n: bit 0 a
 * good frame, bit 1 a bad frame, bit 2 the rate load (the first good frame,
 * both copies of RATE.RX_BITS take FAR_BITS).
 *
 * mz_model_rxd_export_status gives EXPORT_STATUS after symbol n without
 * ACK_SENT, which the transmitter sets: bit 0 HOLD_FAR, bit 1 FAR_ACK, bit 2
 * FAR_MARKER, bit 4 LOCKED, bits 6:5 DEFRAMER, bits 10:8 FAR_BITS.
 *
 * mz_model_rxd_detector gives m(n) of the timing detector.
 */
int mz_model_rxd_data_index(int pair);
int mz_model_rxd_beat(int pair, int *beat, int *bits);
int mz_model_rxd_growth(int pair, int *growth);
int mz_model_rxd_pre_wr(int pair, int *tap, int *value);
int mz_model_rxd_events(int pair);
int mz_model_rxd_export_status(int pair);
int mz_model_rxd_detector(int pair);

/*
 * Coefficient windows of the equalizers after the last decision call.
 * mz_model_rxd_ffe gives tap j (0 to 31) as the FFE window reads it, with
 * RX_FFE_REF.VALUE at the reference tap, and mz_model_rxd_dfe tap k (1 to
 * 64). A write replaces the stored tap at once, so make it after the
 * decision call for n for a window write that completes in slots 36 to 47
 * of frame n; the update of frame n + 1 is then added to the written value.
 * mz_model_rxd_export_tap gives sat16((b_k + 2^7) >> 8) of the present b_k,
 * which is what the export bank takes at a boundary into DFE_EXPORT when
 * read after the decision call of the frame before it.
 */
int mz_model_rxd_ffe(int pair, int tap);
int mz_model_rxd_dfe(int pair, int tap);
void mz_model_rxd_write_ffe(int pair, int tap, int value);
void mz_model_rxd_write_dfe(int pair, int tap, int value);
int mz_model_rxd_export_tap(int pair, int tap);

/*
 * Floating-point model of the same receive chain, in double precision, for
 * the data-mode acceptance figure. It keeps its own state per pair and
 * takes the same samples and the same register values as the fixed-point
 * model (mz_model_float_config copies them from the fixed-point model's
 * settings in force for the pair). mz_model_float_symbol takes symbol n:
 *   state, d1, d0, adc_started, guard, ffe_on, rx_bits as above
 *   x, on      x(n) of the pair's own transmitter and its on flag (symbol
 *              kind not ZERO)
 *   data_mode  1 if symbol n is a receive DATA symbol, as the fixed-point
 *              model decides it (the float model has no deframer)
 * and gives y(n) and e(n) in units of 1.0 (full scale). Its echo canceller
 * uses the same normalized steps, gears and ceiling of g, its equalizers the
 * same mu shifts and reference tap, and its timing loop the same gains. It
 * leaves out every other rounding and saturation, the reciprocal's
 * approximation and snapshots. Its timing loop changes no sample, because
 * both models take the same samples.
 * mz_model_float_theta gives its Theta(n) in units of 2^-32 symbol, and
 * mz_model_float_mse the mean of e^2 over the data-mode symbols since the
 * last mz_model_float_mse_clear, and their count.
 */
void mz_model_float_reset(int pair);
void mz_model_float_config(int pair);
void mz_model_float_symbol(int pair, int state, int d1, int d0,
                           int adc_started, int x, int on, int guard,
                           int ffe_on, int rx_bits, int data_mode, double *y,
                           double *e);
double mz_model_float_theta(int pair);
void mz_model_float_mse_clear(int pair);
double mz_model_float_mse(int pair, int *count);

/* Calls refused so far for a bad argument (each also printed) */
/* Saturated halves (0 to 2) of the last receive call's pass, both phases of that pass */
int mz_model_ec_pass_half_sat(int pair);

int mz_model_error_count(void);

#ifdef __cplusplus
}
#endif

#endif
