Design review
=============

Before design work the plan was reviewed against the requirements by
reviewers who had no part in it. They worked concrete cases through it and
recomputed its budgets. Each fault they could show is listed below with its
fix and the test or run that covers it, followed by the faults found in
later work on the specification. "Planned" marks a test or run that does
not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - Channel z(n) = a(n) + 0.5 a(n-1) with the feedback tap at 0.5: an error
       taken before the feedback subtraction (0.25 a(n-1)) made the equalizer
       cancel the postcursor, the feedback tap decayed and the MSE check could
       fail a good loop.
     - serious
     - The slicer input is y(n) = z(n) minus the feedback sum, and the error
       e(n) = y(n) minus a(n) drives the equalizer, the feedback equalizer,
       the timing loop and the MSE monitor.
     - b2b_postcursor: postcursor loop back to back, b_1 and the MSE
       monitor against the floating-point model. Passes.
   * - An adaptive T/2 equalizer rebuilds its target at any sampling phase, so
       the timing detector has no stable point and the phase word drifts.
     - serious
     - The reference tap is fixed and never adapted, the equalizer starts only
       after a programmed count into FAR_TRAIN, and the detector works on
       y(n).
     - b2b_data_short, b2b_data_medium and b2b_data_long: phase word
       wander over 3,000 DATA symbols on each test loop. Fails on one
       slave pair of the short loop and on every pair of the medium and
       long loops (known issues), where the detector on y(n) finds no good
       stable phase
   * - Both ends send the same training sequence, offset by less than the
       canceller span, so in DUPLEX_TRAIN the canceller learns and removes the
       far-end signal.
     - serious
     - Master and slave use different polynomials for training and for the
       DATA scrambler.
     - tx_training_export for each role's training sequence.
       b2b_duplex_short, b2b_duplex_medium and b2b_duplex_long: DUPLEX_TRAIN
       back to back with loop delays inside the span, ERLE against the
       fixed-point model, MSE against the floating-point model and the
       slicer power held. The design equals the model. Fails on the ERLE
       held within 1 dB of training (known issues)
   * - Ends on separate references drift apart at ppm rates, the echo seen at
       a moving phase outruns the tracking canceller, and the ADC FIFO margin
       runs out.
     - serious
     - With loop timing, a slave chip's PLL follows the phase word of its
       reference pair, and the slave tracks an offset of up to 100 ppm.
     - b2b_freq_plus100 and b2b_freq_minus100: the short loop at 3 bits with
       the slave's clock 100 ppm fast and slow, through the PLL model of the
       back-to-back testbench, every beat right at seed 1. The echo training
       must end after the PLL has locked, which bounds segment 2, and a pair
       whose phase word settles at its wrap slips (known issues).
   * - One export frame lost: an end switches after the other's acknowledged
       frame, its only acknowledged frame is lost, and the other end never
       leaves DFE_EXPORT.
     - serious
     - The far end's marker counts as its acknowledge, an end sends one
       complete acknowledged frame before its marker, and the marker is found
       with up to 16 bit errors.
     - b2b_l1_frame*, b2b_l1_marker_to_* and b2b_l1_*_late: the first and
       second export frame of each end and each marker corrupted in turn on
       the way to the other end, with either end's frames arriving first.
       Fails while no export frame gets through (see the known issues)
   * - Echo adaptation ignored the tentative decisions, which the requirements
       ask to drive it.
     - minor
     - First stated as a deviation, then replaced by the decision-directed
       update (see below).
     - See the decision-directed row below
   * - A rate change committed at the same index at both ends took effect
       about one round trip apart, and the decoder used the wrong bit count
       for up to 48 symbols.
     - serious
     - Each direction counts DATA symbols from its marker, each half of an
       indexed commit uses its own counter, and every symbol carries its rate
       through the traceback.
     - apb_regs for the transmit half of the indexed commit. b2b_l2_rate:
       back-to-back rate change under traffic at one index, every decoded
       beat and its bit count compared, an overrun across the change. Fails
       while the startup does not reach DATA
   * - A coefficient access issued between a pair reset request and its
       boundary read undefined data from the clearing pass, or a write
       overrode its zeros.
     - serious
     - The pair is in reset from the request to the end of the clearing pass,
       and any access in that window or still waiting completes with an error
       and no effect.
     - reset_mid_traffic for the transmit windows, ec_window for the echo
       window in every slot and right after a pair reset request,
       coef_resets for the echo, FFE and DFE windows through pair resets
       written in every slot and through global resets, each with an access
       from the first cycle after the reset
   * - After a silence the leaky power estimate lags the delay line, and with
       a leak shift of 10 the step reaches about 2.7 times its steady value
       and the coefficients saturate.
     - serious
     - Echo updates hold while the transmitter is off and for 384 symbols
       after it turns on, and the leak shift is limited to 6 to 8, which keeps
       the step within 1.29 times its steady value.
     - ec_leak_edges: silence, training, silence and training at leak shift
       8, bit-exact, every pass's updates against the 384-symbol hold, no
       saturation. ec_silent_p_zero: P reaches zero and D stays at eps
   * - A read right after a snapshot request mixed values of two symbols.
     - minor
     - A status bit shows the snapshot in force, and reads of a selected set
       wait until it is.
     - snap_reads: a read of the echo, FFE or DFE set right after
       ``SNAP_REQ`` written in every slot waits until the hold is in force
   * - One echo canceller, about 50,000 cells, is larger than one layout run
       handles.
     - serious
     - ``LANES`` sets the lanes and taps with the slot plan unchanged. Layout
       runs at reduced ``LANES`` from the same configuration.
     - Planned: synthesis at full size, layout at reduced ``LANES``
   * - A decision-based delta seemed ready only near slot 64, after the
       slot-50 deadline of the one-symbol update delay.
     - serious
     - The finding no longer holds. The phase-1 half of pass n estimates
       d_1(n+1), so e(n) is ready in slot 39 and the delta in slot 42, six
       slots before its register is loaded.
     - Proof mz_ec_schedule (``make formal``): delta loads in slots 1 and 25,
       each held through its use window
   * - The deadline table undercounted latency by about two slots.
     - minor
     - The table was recomputed from the stage counts, and the proof checks
       the RTL's.
     - Proof mz_ec_schedule: reads, write-back, reduction and estimate slots
       of the RTL
   * - The reciprocal pipeline could overwrite g(n) before the phase-1 delta
       used it.
     - minor
     - The pipeline starts in slot 0, and g(n) is written in slot 20 and held
       for one frame, which covers its uses in slots 34, 40 and 62.
     - Proof mz_nlms_step: g changes only at the end of slot 20 and is read
       only in slots 14, 34 and 40
   * - Echo adaptation ignored the decisions, although the deadline can be met
       with d_0(n) as the equalizer's newest sample.
     - serious
     - Fixed in the specification. The full-duplex states update from e(n)
       through a filtered-symbol delay line per phase (27 macros per pair),
       ECHO_TRAIN from the residual. The echo canceller and step control
       implement both sources.
     - b2b_duplex_* and b2b_data_*: DUPLEX_TRAIN and DATA back to back,
       bit-exact against the fixed-point model on two pairs of each chip,
       ERLE against the fixed-point model and MSE against the
       floating-point model. The design equals the model
   * - Resetting the pair that disciplines a slave chip's PLL took the other
       pairs down.
     - serious
     - Fixed. The PLL holds its frequency and the reference moves to a pair in
       DATA (``CHIP_CTRL``, ``pll_ref_pair_o``, ``pll_ref_hold_o``).
     - pll_ref_failover: reference pair reset and sent to FAIL under traffic
       on a slave chip, hold, move and return, the other pairs bit-exact.
       b2b_los_slave and b2b_los_master: the slave's reference pair reset, or
       lost through loss of signal, back to back
   * - Path metrics of 17 bits wrap, and a modular comparison picks the wrong
       path once two compared metrics differ by 2^16 or more.
     - serious
     - Branch metrics are at most 8128 and never negative, and every state
       is reached from every state in four steps, so two candidates of one
       state differ by at most 6B = 48768.
     - Proof mz_tcs_pm_compare (``make formal``): the add-compare-select and
       the best-state search agree with unwrapped metrics for every spread
       below 2^16. Proof mz_tcs_pm_spread (``make formal``): no two metrics
       of the decoder differ by more than 5B for any input, at the design's
       widths. The decoder's checker asserts the same bound in every test,
       and 4B from the fifth symbol on.
   * - One FIFO error shifted the pairing of samples and symbols for good.
     - serious
     - Fixed by zero substitution and discard counts. The testbench models the
       FIFOs from the converter ports.
     - adc_fifo_errors, dac_underflow_align, fifo_rate_offset for a
       sustained converter rate offset on one pair with the others bit-exact
   * - A pair reset at one end could not retrain because the far end never
       left DATA.
     - serious
     - Fixed in the specification by loss-of-signal detection, which returns
       the far end to SILENCE. The sequencer implements it.
     - los_ref_move for the loss detection at one end, its return to
       SILENCE and the move of the timing reference. b2b_los_master and
       b2b_los_slave: pair reset of one end in DATA, loss declared at the
       other end, both ends back in DATA, the other pairs bit-exact. The
       design equals the model. Fails on the energy-detect level and the
       retraining order (known issues)
   * - A rate change lost payload bits because beats carried no bit count.
     - serious
     - Fixed by ``tx_payload_bits_o`` and ``rx_payload_bits_o``.
     - tx_pam_all for the transmit bit count at every rate. b2b_l2_rate for
       the receive side
   * - The decision-directed echo update was normalized by the power of x,
       but e(n) and the filtered symbols both carry the equalizer's gain, so
       its step grew with the square of that gain: 17 times the intended step
       on the short loop, where the full-duplex ERLE fell from 46 to 15 dB,
       and 280 times on the medium loop, where the update diverged.
     - serious
     - Fixed in the specification and the design. With the decision source,
       P averages the mean square of the filtered symbols that the pass
       shifts in, and the gain is shifted by 2 in place of 11.
     - rx_decision_echo and every top-level test in the full-duplex states,
       bit-exact against the model. b2b_duplex_short and b2b_duplex_medium
       for the ERLE and MSE back to back
   * - The feedback equalizer adapted while the timing loop acquired, before
       the equalizer started, which gave the detector a false stable point
       half a symbol late, and the far end's precoder assumes a cursor of
       exactly 1, which a reference tap set below the unit cursor does not
       give in the training time.
     - serious
     - Fixed in the specification and the design. The feedback update waits
       for ``SEQ_STATUS.FFE_ON``, and the reference value must give the
       unit cursor (receiver specification).
     - seq_erle, rx_snapshot_loops and b2b_startup for the hold, bit-exact.
       b2b_data_short and ``make b2b-model`` for data at 3 bits
   * - The timing detector on y(n) settles where the precursor at y
       vanishes, which on the medium and long loops is not near the best
       sampling phase, and a slave whose segment 2 is short still moves its
       phase after its echo training.
     - serious
     - Open. Segment 2 must be long enough for the slave's loop to settle
       (startup specification). No detector tried gives a good stable phase
       on every loop (known issues).
     - b2b_duplex_* and b2b_data_* (known failures), ``make
       b2b-duplex-model`` for the model alone
   * - The cursor gain stage, adapting while the far end is silent in the
       local final ECHO_TRAIN, sees residual echo alone and climbs to its
       rail before DUPLEX_TRAIN, where it scales the echo step.
     - serious
     - Fix adopted in the plan: the gain adapts only while the far end's
       signal is there and holds through local echo training and silence,
       and the equalizer gear counts hold too. Not yet in the specification
       or the design.
     - Planned: master and slave startup with the gain read at the end of
       each segment
   * - A timing detector on the fixed reference-tap path loses its reference
       in DATA, because the line then carries the precoder's output and the
       detector gains a bias of about b_1 times the cursor at SWITCHOVER.
     - serious
     - Open. The detector is to be chosen on floating-point runs through
       SWITCHOVER and DATA at each loop's rate. The study so far found no
       detector that meets the lock, error and wander targets on every loop
       (receiver specification, Detector study).
     - ``make b2b-model B2B_MODEL_PROGRAM=timing`` for the study. Planned:
       the phase across SWITCHOVER inside the wander bound on every loop
   * - The MSE check for DATA used the transmit rate's need with no margin,
       while the receive rate is set by the far end.
     - minor
     - Fix adopted in the plan: the check uses the receive rate's need less
       the export and tracking allowances, and a far end that announces
       another rate sends the pair to FAIL. Not yet in the specification or
       the design.
     - Planned: a far end announcing a rate other than ``RATE.RX_BITS``
   * - Survivor decisions arrive near slot 54, after the echo update's
       slot-50 deadline, so they cannot drive the echo update.
     - serious
     - The echo update keeps the slicer's zero-delay decision, as the design
       already does. Survivor decisions may drive only the equalizer, the
       cursor gain and the timing loop.
     - Proof mz_rx_schedule (``make formal``) for the present decision
       slots. Planned: the proof extended to the slots of every loop's
       decision
   * - Timing sign-off named only the slow corner.
     - minor
     - Fixed. The layout is signed off for setup and hold at the slow and
       fast corners with separate minimum and maximum port delays.
     - ``make pnr``, each block at both corners
   * - A frequency offset reached pairs that trained before the reference
       locked, because each pair followed the far end's slip on its own phase
       word.
     - serious
     - Fixed. The reference is ``REF_PAIR`` while usable, otherwise the
       candidate whose loop has run longest, and it moves in any state, not
       only in DATA. The PLL follows the reference pair's phase word, and only
       the reference pair runs its loop integrator. A reference taken before
       its loop has locked still drives the PLL with its acquisition (known
       issues).
     - ref_move_order and pll_ref_failover for the move rule.
       b2b_freq_plus100 and b2b_freq_minus100 at 100 and -100 ppm back to
       back, b2b_freq_ref_late with the preferred reference started last and
       b2b_freq_ref_reset with it held in reset
   * - A slave pair reset in DATA and restarted late takes the master's final
       ECHO_TRAIN as its onset, and a one-way dropout lets the slave take
       running DATA as an onset.
     - serious
     - Fixed in the specification and the design. At every entry to SILENCE
       the slave arms its onset only after ``SEQ_QUIET`` quiet symbols, and
       the master waits for twice ``SEQ_QUIET`` and goes back to SILENCE
       when a far-end check finds the line quiet (startup specification,
       Return to SILENCE).
     - seq_silence, seq_slave_onset and seq_fail for the counts and the
       retry. b2b_los_master, b2b_los_slave, b2b_los_master_late,
       b2b_los_slave_late, b2b_dropout_to_slave and b2b_dropout_to_master
       back to back
   * - A slave armed on a dead line takes the master's segment 2 as its
       onset when the line comes back while the master retries (for example
       after a 12,000-symbol cut toward the slave), answers the master's last
       segment 3, and then sees the master in its own final ECHO_TRAIN, so the
       ERLE check fails.
     - serious
     - Fixed. Each role checks the far end's energy at ``SEQ_GUARD`` plus
       2^``ED_SHIFT`` symbols into every segment in which the far end
       transmits and in its last frame, and a quiet check returns the pair
       to SILENCE without FAIL.
     - seq_fail for the far-end check. Planned: a 12,000-symbol cut at the
       reset segment lengths and a line connected in the master's segment 2
   * - The firmware procedure for the energy-detect level could write a
       level above the far end's power when the echo residual exceeds it, so
       that the next SILENCE never sees an onset.
     - serious
     - Fixed in the specification. The level is the larger of the reset
       value and the smaller of sqrt(P R) and P/2, and with R above P/2
       only the path-metric monitor finds a loss.
     - Planned: the procedure run on the reach loop
   * - The detection time used for ``SEQ_QUIET`` counted only the power's
       decay and left out the residual floor and the path-metric monitor.
     - minor
     - Fixed in the specification. The detection time is the later of the
       two paths, with the residual floor in the decay.
     - b2b_los_master and b2b_los_slave for the measured times
   * - The master's check that segment 3 was answered looks at one symbol of
       an energy detect that lags by about 420 symbols, so a slave lost just
       before the end of segment 3 counts as an answer.
     - minor
     - Covered by the far-end check in DUPLEX_TRAIN, which returns the pair
       to SILENCE.
     - Planned: slave reset 300 symbols before the end of the master's
       segment 3
   * - The procedure read the far end's power at the interrupt that ends
       segment 3, after the far end has stopped, so the level could fall
       below the residual.
     - minor
     - Fixed in the specification. P is read inside the last FAR_TRAIN.
     - Planned: the procedure with read delays of 0 to 500 symbols
   * - With a clock offset and segment 2 at 300 symbols the slave's PLL has
       not locked when the slave's ECHO_TRAIN raises the hold, and the slave
       drifts by up to a symbol over segment 3.
     - serious
     - Fixed in the specification. ``SEQ_SEG2`` must exceed ``SEQ_GUARD`` by
       1,024 ln(38.55 ``SEQ_SEG3`` / 4,096) symbols (receiver specification,
       Loop timing), which the reset values meet. The offset tests run
       segment 2 at 4,096.
     - b2b_freq_plus100 and b2b_freq_minus100
   * - ``REF_PAIR`` returning at its first FAR_TRAIN frame becomes the
       reference before its loop has locked, and the PLL takes its
       acquisition as frequency and moves the whole slave chip.
     - serious
     - Open. Taking a reference only after its loop has locked would change
       the reference rule. Listed in the known issues.
     - Planned: b2b_los_slave with a clock offset, the other pairs' words
       within 1/64 symbol
   * - The PLL makes the reference pair's loop third order, which is stable
       only above a minimum detector slope that the adapted equalizer may not
       give.
     - serious
     - Open. The receiver specification gives the stability condition. The
       medium and long loops were not run with an offset.
     - Planned: the offset tests on the medium loop, with and without the
       integrator
   * - A pair that was the reference when its loop stopped resumes with its
       stale integrator when it becomes the reference again, so the offset
       is counted twice for a while.
     - minor
     - Stated in the receiver specification (Loop timing). Not changed in
       the design.
     - Planned: ``RX_TIMING_INT`` of the returning pair at its first running
       symbol
   * - The loss tests expected the reference back on pair 0 after its first
       DATA frame, while the reference rule brings it back after its first
       FAR_TRAIN frame.
     - minor
     - Fixed in the tests.
     - b2b_los_slave
