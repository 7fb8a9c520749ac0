Known issues
============

This list holds every feature not yet built, every test that fails, every
target not yet met and every weakness found so far, each with its reason.
A figure names the make target that measured it.

Features not yet built
----------------------

=============================== ========================================================
Item                            Reason and present behaviour
=============================== ========================================================
Layout of the whole block       ``make pnr`` lays out the units of one pair, the
                                control unit for one pair and the echo canceller at
                                ``LANES`` 2. The echo canceller at ``LANES`` 16
                                (about 110,000 cells), ``mz_pair`` and ``mz_top`` are
                                not laid out. The flow stops at the final timing and
                                routing reports, without metal fill, GDS, DRC of the
                                PDK's rule deck or LVS.
Cursor gain stage, equalizer    The plan's cursor gain after the equalizer sum, the
gear schedules, export error    equalizer and feedback equalizer gear schedules over
budget, receive-rate MSE check  FAR_TRAIN and DUPLEX_TRAIN, the export's error budget,
                                the MSE check for DATA from the receive rate's need and
                                the move to FAIL when the far end announces another rate
                                are neither specified nor built. The reference tap stays
                                fixed at ``RX_FFE_REF``, which firmware must set for
                                each loop.
=============================== ========================================================

Tests that fail
---------------

These tests fail against the present design and are listed in
``dv/tests/known_failures.list`` with the checks that they fail. A run of
one of them counts as a known failure only when those checks are its only
errors, so the comparison with the fixed-point model, the work counters of
``b2b_uc1`` and the beats of the pairs that carry data still fail the step.
In every one of them the design equals the fixed-point model in every
compared value (x, dg, residual, z, y, a, e, xf and ``pll_phase_o`` on
pairs 0 and 1 of both chips, and every decoded beat against the model's
decoder). They fail on the link itself, which the model shows in the same
way. The figures are from one run of each (seed 1, random start, as in
``make test``).

=========================== ==========================================================
Test                        Stimulus, expected and seen
=========================== ==========================================================
``b2b_freq_ref_reset``      Sequencer startup on the short loop at +100 ppm with
                            ``SEQ_SEG2`` 4,096, the slave's pair 0 held in reset and
                            the master's never started. Expected: every beat of
                            pairs 1 to 3 right. Seen: pair 3 of both chips reaches
                            DATA, but slave pair 3 leaves it through the loss
                            detector 1,580 symbols later with 1,145 of its 1,433
                            beats wrong, and only 1,486 of master pair 3's 2,006
                            beats line up with the far end's payload. Pairs 1 and 2
                            carry 1,908 to 1,934 beats without an error, the
                            reference is pair 1 with the hold low in DATA, and the
                            PLL's error is 6,735 words (6,710 locked). Failing
                            checks: ``payload`` of pair 3.
``b2b_duplex_short``        Manual bring-up on the short loop without NEXT. Expected:
                            the full-duplex ERLE within 1 dB of the training ERLE.
                            Seen: 38.0 to 41.9 dB on the master's pairs after 43.9 to
                            48.2 dB, and 19.5 to 25.7 dB on the slave's after 42.6 to
                            42.7 dB. The slave loses most because its timing loop
                            moves the sampling phase after its echo training. The
                            master's loss is the residual of the normalized
                            decision update (see the weaknesses). Failing check:
                            ``duplex_erle``.
``b2b_data_medium``,        Medium loop. Expected: as on the short loop. Seen: in
``b2b_duplex_medium``       ``b2b_duplex_medium`` the full-duplex ERLE falls to -0.1
                            to 18.0 dB on the master and 0.1 to 2.1 dB on the slave
                            after 42.7 to 49.7 dB of training, slave pair 0's slicer
                            input power falls by 3.2 dB, and the DUPLEX_TRAIN slicer
                            MSE of pair 3 of both chips lies 0.6 and 1.0 dB from the
                            testbench's floating-point equalizer. In
                            ``b2b_data_medium`` the reference pair's phase word
                            wanders 15,380 (master) and 318,086 (slave) against the
                            limit of 4,096, and 2,787 to 2,980 of the 3,404 beats of
                            each pair differ from the far end's payload, at a DATA
                            slicer MSE of -28.8 dB, the variance of a uniform error.
                            The timing loop has no good stable phase on this loop.
                            Failing checks: ``duplex_erle``, ``slicer_power``,
                            ``float_mse``, ``wander``, ``payload``.
``b2b_data_long``,          Long loop. Seen: in ``b2b_data_long`` the reference
``b2b_duplex_long``         pair's phase word wanders 710,579 (master) and 1,115,975
                            (slave), and 2,950 to 2,979 of the 3,404 beats of each
                            pair differ from the far end's payload. In
                            ``b2b_duplex_long`` (no NEXT) the full-duplex ERLE falls
                            from 42.5 to 50.2 dB at the end of echo training to 1.2
                            to 18.5 dB, the slave's slicer input power falls by 6 to
                            12 dB, and the DUPLEX_TRAIN slicer MSE lies 0.6 to
                            2.1 dB from the floating-point reference on master pair
                            0 and slave pairs 0, 1 and 3. Failing checks:
                            ``wander``, ``payload``, ``duplex_erle``,
                            ``slicer_power``, ``float_mse``.
``b2b_uc1``                 Startup to DATA at 128-PAM, then 2,000 DATA symbols.
                            Expected: ``EC_UPD_TOTAL`` grows by 768 per symbol.
                            Seen: every pair reaches DATA (frame 13,015) and leaves
                            it through the loss detector 1,479 to 1,626 symbols into
                            the run, in the design and the model alike, so the
                            updates stop there and ``EC_UPD_LAST`` reads 0 at the
                            end. The DATA slicer MSE is -46.7 to -47.1 dB, within
                            0.2 dB of the floating-point model. ``EC_PROD_TOTAL``
                            grows by exactly 768 per symbol, and both counters equal
                            the testbench's count of passes and updating passes
                            (``work_counters`` passes). See Data mode at 4 to 6
                            bits. Failing check: ``uc1_updates``.
=========================== ==========================================================

Targets not met
---------------

=============================== ========================= ===================================
Target                          Best figure               Reason
=============================== ========================= ===================================
96 MHz at the slow corner,      -0.45 ns worst setup      Measured by ``make synth`` on the
full design                     slack by the synthesis    present design (1,180,327 cells).
                                estimate (-0.86 ns on the The netlist timing, with wires by
                                previous revision)        area and fan-out, gives -2.09 ns.
                                                          Its worst paths, about 11.9 ns and
                                                          33 levels, run from the control
                                                          unit's pair reset flag into the
                                                          32-bit event and segment counters.
                                                          Next is the timing loop's early
                                                          multiply (-1.92 ns, 45 levels). On
                                                          the previous revision the
                                                          transmitter's DATA symbol index led
                                                          (-2.47 ns). Of the worst path, 5.70
                                                          ns are cell delay and 6.21 ns the
                                                          wire-load estimate. Without wire
                                                          loads every path meets the clock by
                                                          1.93 ns or more. A run on the
                                                          design before the mend of the
                                                          manual segment, which changes only
                                                          the control unit, gave -1.10 ns and
                                                          put the receive front end's DC
                                                          difference first (-2.40 ns, 42
                                                          levels), so the figures and the
                                                          order of the paths move between
                                                          runs of nearly the same design. The
                                                          timing loop now copies its gains in
                                                          slot 42 and forms Theta for each
                                                          outcome of the integrator's
                                                          saturation beside it, the
                                                          reciprocal and the power update
                                                          copy the error source (and the leak
                                                          shift) a slot ahead, the detector
                                                          clears m(n) after the products when
                                                          no decision came, and the DC
                                                          difference takes the FIFO's sample
                                                          ungated. Earlier rounds split the
                                                          feedback equalizer's sum into
                                                          carry-save form, picked the high
                                                          half of the echo lane and the
                                                          equalizer's pair accumulators by
                                                          the carry of the low half, split
                                                          the product additions between the
                                                          two multiply stages, and put
                                                          operand registers in front of every
                                                          multiply, carry-save rows across
                                                          the first multiply stage, slot
                                                          strobes from flops decoded one slot
                                                          ahead, the monitors' power update
                                                          in half-word additions, the
                                                          equalizer's step shift one-hot, the
                                                          reciprocal's corrections without a
                                                          borrow chain and the DC shift next
                                                          to its shifter. The same design
                                                          without the copies in the power
                                                          update gave -0.38 ns.
Data-mode acceptance            Short loop, 3 bits: met   Slicer MSE within 0.5 dB of the
                                on all eight pairs of     floating-point model and decoded
                                ``b2b_data_short``        bits equal to the C trellis decoder
                                and on every end of       on every test loop. The design
                                ``make b2b-model`` (seeds equals the model and its decoder on
                                1 to 8)                   every loop, and its slicer MSE is
                                                          within 0.2 dB of the floating-point
                                                          model, but only the short loop at
                                                          3 bits carries data. The medium and
                                                          long loops do not (see Tests that
                                                          fail), nor do 5 and 6 bits (see
                                                          Data mode at 4 to 6 bits). Two
                                                          rounds of fixes were made: the
                                                          normalized decision-directed echo
                                                          step, and the feedback equalizer's
                                                          hold with the unit cursor.
Use case 1, four pairs at       Not met: no data at       ``b2b_uc1`` is written (2,000 DATA
128-PAM for 40,000 symbols      128-PAM; 768 products per symbols in CI, 40,000 with
                                symbol (``make test``)    ``+FULL``), but the link does not
                                                          carry data at 128-PAM. The model's
                                                          DATA error on the short loop is
                                                          -27.7 to -35.0 dB, where the code
                                                          needs -45.3 dB (see Data mode at 4
                                                          to 6 bits).
``make ci`` in about half an    25 minutes (1,522 s) on 8 Measured by ``.ci/run`` on a clean
hour                            cores, on the present     clone with the steps side by side:
                                design; 24 minutes (1,442 ``test`` took 1,424 s, ``mutants``
                                s) in CI's landing run of 1,497 s, ``coverage`` 1,229 s and
                                the previous revision and ``formal`` 721 s of it. The same
                                51 to 57 minutes on       checks, with a few test runs fewer,
                                earlier revisions         took 51 minutes (3,077 s) on a
                                                          clean clone and 57 minutes (3,430
                                                          s) in CI on earlier revisions, so
                                                          the time depends on the machine
                                                          more than on the design, and the
                                                          aim is not met reliably. On 2 cores
                                                          CI's 2-hour limit is at risk.
=============================== ========================= ===================================

Weaknesses found
----------------

Link and back-to-back testbench

- The reset value of ``RX_FFE_REF`` (1.0) is too small for the short loop.
  With the test shaper the main cursor is 0.191 of full scale, so the
  decision-directed training starts from a closed eye. The back-to-back
  bench sets the reference tap to the unit cursor from the shaped symbol
  response (5.225), and firmware must do the same from the loop. With 0.8
  of it, the cursor reaches only 0.91 by the end of the shortened
  DUPLEX_TRAIN, and no pair carries data at 3 bits (``make b2b-model`` with
  ``-share 0.8``).
- On the long loop the unit cursor needs a reference value of about 59 at
  the loop's ``RX_GAIN`` of 2.0, beyond the range of ``RX_FFE_REF``
  (below 32), so the bench clamps it. An ``RX_GAIN`` of 4.0 would bring it
  to about 30, and the echo sum of the long loop (0.619 at 2.0) would stay
  below the 1.9 of the generator's check.
- The manual data bring-up commits DATA on both chips at one boundary, so
  each receiver enters data mode one loop delay (33 symbols) before the far
  end's first precoded symbol. Receive DATA symbol s is then not transmit
  DATA symbol s of the far end, the decoder starts in state 0 on a training
  symbol, and the payload is compared at the best offset. The marker of the
  sequencer bring-up lines them up exactly.
- ``make b2b-model`` adds NEXT from the one sibling pair that the model
  holds, where the back-to-back tests add it from three.
- Without the hold of the feedback equalizer, a slave pair whose sampling
  offset is 6,000 to 7,000 units of T/196608 locks about half a symbol
  late and carries no data (``make b2b-model`` with ``-offset 6000`` on the
  model before the hold). With the hold it carries data.
- The cursor of y(n) reaches 0.976 by the end of the shortened training,
  which is enough at 3 bits only (see Data mode at 4 to 6 bits). The
  specification gives no bound on the cursor at the export, and the MSE
  check at the end of DUPLEX_TRAIN is the only gate before DATA.
- The startup tests set ``SEQ_ERLE_MIN`` to 1 and ``SEQ_MSE_MAX`` to
  -12 dB, because the monitors give only 6.5 to 6.8 dB of ERLE after the
  shortened final echo training on the short loop. These checks are not
  tested at their reset values.
- With the shortened echo training the residual of a pair whose far end is
  silent (0x00012000 to 0x00040000 on the short loop) lies above the reset
  value of ``SEQ_ED_LEVEL`` (0x00004000), so a far end lost in DATA is
  found only by the path-metric monitor. The loss and dropout tests set
  ``SEQ_ED_LEVEL`` to 0x00100000, between that residual and the far-end
  power, and ``SEQ_QUIET`` to 512. No test runs the firmware procedure of
  the startup specification (section Energy-detect level), and the other
  back-to-back tests keep the reset level and ``SEQ_QUIET`` at 64, which is
  shorter than the detection time plus a round trip.
- The reset value of ``SEQ_ED_LEVEL`` rests on the far-end power measured on
  the short loop, scaled to the other loops by received powers computed from
  the test loop tables. The medium, reach and long loops were not measured,
  and the long loop's far-end power lies only 5.5 dB above the level.
- A master whose slave never answers repeats segments 1 to 3 without limit,
  and no register counts the returns to SILENCE. Only
  ``IRQ_STATUS.STATE_CHANGE`` shows them.
- The far-end check of DUPLEX_TRAIN finds a silent slave only when the
  canceller's residual is below ``SEQ_ED_LEVEL``. With the shortened echo
  training of the tests it is not, so a slave lost in segment 4 or 5 leads
  the master to the MSE check or the export timeout. ``MON_PWR_ED`` also
  lags a far end that goes silent by about 420 symbols on the short loop,
  so every far-end check passes a far end lost less than that before it.
- A silence timeout still sends the pair to FAIL (cause 1). A slave that
  enters SILENCE in the master's segment 2 needs ``SEQ_SILENCE_TIMEOUT``
  above ``SEQ_SEG2`` + ``SEQ_QUIET``, which the back-to-back tests first
  did not give, so ``b2b_los_slave_late`` with ``+SEG2=16384`` failed with
  cause 1 until the test's timeout was raised.
- No test cuts a line at the reset segment lengths, or restores it in the
  middle of the master's segment 2, which is the case that the far-end
  checks exist for. The selftest and the top-level tests check the far-end
  checks one end at a time.
- A marker with more than 16 bit errors is not found, and the specification
  gives no second marker. The training descrambler turns each wrong symbol
  into three bit errors, so the L1 tests corrupt 4 marker symbols (at most
  12 bit errors) and do not drop it whole. Inverting one frame's samples
  leaves the slicer input near zero, so only 3 or 4 of the 4 symbols are
  decided wrongly. The drop delay of 25 frames holds for the short loop
  only.
- The marker error tests (``b2b_marker_errors_*``) invert whole far-end
  symbols on the wire. The change is placed from the far end's first DAC
  FIFO read on the nominal strobe grid, so it holds only for the first run
  after the global reset and without DAC underflow or strobe jitter. The far
  end's own echo path keeps the symbol it sent. Both tests run on the short
  loop with seed 1 only.
- The marker error tests set ``SEQ_EXPORT_TIMEOUT`` to 5,000, about 500
  symbols after the other pairs reach DATA (seed 1). With the startup tests'
  12,000, pairs that reached DATA left it again through the loss detector
  1,500 to 2,200 symbols later (frames 14,417 to 15,142, slicer MSE about
  -27 dB), trained again and failed the ERLE check with cause 2 at frames
  21,506 and 21,835, in the design and the model alike. So a startup run
  with more than about 1,500 DATA symbols does not hold DATA on the short
  loop.
- With ``b2b_marker_errors_end`` at the 12,000 timeout, the far end of the
  pair that missed the marker (slave pair 1) left DATA through the loss
  detector at frame 14,417, while the missing end still sent DATA symbols
  from SWITCHOVER. In SILENCE it never saw ``SEQ_QUIET`` quiet symbols and
  failed with cause 1 at frame 18,513, 1,925 frames before the missing end's
  own export timeout (cause 4, frame 20,438). The startup specification
  assumes that the far end stays in DATA until the silence and gives no rule
  for this order. The design equals the model.
- In the passing ``b2b_marker_errors_end`` run the far end left DATA 989
  frames after the missing end entered FAIL, within 10 frames of the frame at
  which it left DATA in the run above with the missing end still sending. So
  that run does not show that the silence caused the loss. In
  ``b2b_marker_errors_spread`` the far end stayed in DATA until the failure
  with either timeout, and left it 434 (12,000) and 442 (5,000) frames
  after it.
- A pair reset clears the model's receive state to zero, so its receive
  DATA index reads 0 instead of -1 until the model's first receive call
  after the reset. The back-to-back testbench takes this as data mode for
  the frames of the reset (printed as "model receiver in data mode" right
  after the reset in the loss and marker error tests). The design and the
  model are compared as before, but the testbench's own floating-point
  chain sees those frames in data mode.
- The back-to-back testbench compares pairs 0 and 1 of each chip with the
  fixed-point model, because the model holds four pairs. On pairs 2 and 3
  the reference is the bench's own floating-point equalizer on the design's
  residuals, so a fault of their front end or echo canceller is not found.
- Echo training in the back-to-back tests of ``make test`` is shortened to
  3,000 to 6,000 symbols, below the 30,000 of the ERLE target. Only
  ``make link`` trains for 30,000 symbols or more.
- The sequencer tests of ``make test`` (``b2b_startup``, ``b2b_l1_*``,
  ``b2b_l2_rate``, ``b2b_uc1``, ``b2b_uc4`` and ``b2b_marker_errors_*``)
  shorten segment 2 to 300 symbols. The loss and dropout tests
  (``b2b_los_*``, ``b2b_dropout_*``) and the clock offset tests run it at
  4,096 symbols. With 300 symbols pair 0 of the loss tests returned to DATA
  in step, but the slave ends decoded at a slicer MSE of -22 to -26 dB and
  the other pairs left DATA through the path-metric monitor 1,539 to 6,332
  DATA symbols in. 300 symbols is below the echo canceller's 384-symbol
  hold, so the master's preliminary echo training makes no update, and below
  the length that the startup specification requires for the slave's timing
  loop to settle, so the tests that use it run outside the specification's
  range. The manual tests (``b2b_data_*``, ``b2b_duplex_*``,
  ``b2b_postcursor`` and ``b2b_rx_backpressure``) shorten it to 1,000
  symbols, which is also too short for the slave's loop on the short loop
  (below for the full-duplex tests). ``make link`` uses the reset value,
  16,384.
- ``b2b_uc1`` in ``make test`` runs without NEXT, which use case 1 includes.
  ``make link`` runs it with ``+NEXT``.
- ``make link`` has not been run in full. One of its runs was started to
  see that it starts correctly (verification document, section Continuous
  integration).
- The timing detector works on y(n), after the feedback sum, so the loop
  settles where the precursor at y vanishes. Once the equalizer adapts, it
  removes that precursor at any sampling phase, and the loop keeps no
  restoring force. With the reference tap at the unit cursor, as in the
  tests, the short loop still settles within 1/16 symbol of its best phase
  (phase words 38,600 to 40,700 against the best slicer MSE, -38.1 dB at
  36,864, in runs at a fixed phase). On the medium loop the master's phase
  moves 7,600 to 9,800 words after its echo training in two of three seeds
  and ends about 1/10 symbol before the best phase (-18 dB against -22 dB),
  and it slips by whole symbols in the third. The medium slave and the
  long-loop ends slip or move by up to 1/5 symbol, whatever the length of
  segment 2. With the phase held from the end of echo training, the
  full-duplex ERLE is 40.1 to 41.1 dB (master) and 37.3 to 37.6 dB (slave)
  on the medium loop and 38.9 to 40.1 dB on the long loop. These figures
  come from ``make b2b-duplex-model`` with seeds 1 to 3 (``-seg2 1000
  -hold`` for the held runs and ``-phase`` for the fixed ones). Earlier runs with the reference
  tap at 0.8 of the cursor found the short loop's only stable phase at the
  edge where the eye closes.
- The ``b2b_duplex_*`` tests shorten segment 2 to 1,000 symbols, below
  what the startup specification requires for the slave's timing loop to
  settle, because with the reset value of 16,384 a run takes about half an
  hour of the simulator on a loaded machine, against the runner's limit of
  600 s. On the short loop in the model (``make b2b-duplex-model``, seeds 1
  to 3) the slave's full-duplex ERLE is 14.8 to 22.3 dB after 42.6 to
  43.2 dB of training with 1,000 symbols, and 42.7 to 43.9 dB after 42.7 to
  43.0 dB with 16,384 (``-seg2 16384``). The master's is 38.2 to
  41.1 dB after 43.7 to 51.1 dB either way (next items).
- Three other detectors were tried on the model by a harness that is not
  kept in the repository, and none is adopted. An early-late detector,
  a(n) (u_9(n) - u_11(n)) with the reference tap at 10, has a restoring
  force, but its intersymbol interference moves the phase by up to half a
  symbol at ``KP`` 12, and at ``KP`` 6 to 8 it no longer acquires. The
  difference of the two equalizer taps beside the reference tap does not
  hold the phase either. Mueller-Muller with y(n - 1) replaced by the slicer
  input that the reference tap alone gives (its product minus the feedback
  sum) has one stable phase on the short loop and on the medium master,
  but that phase still moves 4,700 to 6,500 words in DUPLEX_TRAIN, the
  medium slave slips, and the short-loop master loses 5 to 9 dB of ERLE
  against the present detector. With ``I_EN`` clear and ``KP`` 12 the
  medium slave reaches the same phase from every start, with a slicer MSE
  of -28.4 dB and 34.3 to 36.4 dB of full-duplex ERLE, but the medium
  master still moves 5,300 to 5,800 words and the long loop still slips.
  With every segment at its reset length and ``I_EN`` clear, this detector
  holds one phase on the short and medium loops from every start tried. The
  full-duplex ERLE is then 40.4 to 40.6 dB (master) and 43.6 to 44.6 dB
  (slave) on the short loop and 34.2 to 37.2 dB and 33.4 to 34.3 dB on the
  medium loop, where the DUPLEX_TRAIN slicer MSE is -31 to -33 dB and one
  slave run of six slipped. The long loop gives about 30 dB at ``KP`` 11
  without a common phase. The present detector with ``I_EN`` clear gives
  37.7 to 39.9 dB on the long loop at these lengths but slips on the medium
  loop. This detector is the most promising change found, and the
  specification does not contain it yet. In DATA its two terms no longer
  see the same postcursors, because the far end's precoder uses the
  exported taps of the whole equalizer. In the data bring-up of ``make
  b2b-model`` on the short loop it left 500 to 1,240 words of phase wander,
  and one slave pair lost 498 beats at ``KP`` 11, where the present detector
  with ``I_EN`` clear gives 72 to 297 words and no wrong beat.
- With ``I_EN`` set, the integrator of the medium and long loops takes up a
  frequency that is not there, and the phase word ramps by about 3 words a
  symbol while the equalizer follows it, so the slicer MSE stays near
  -21 dB as the phase turns. With ``I_EN`` clear and ``KP`` 8 (``make
  b2b-duplex-model``, ``-seg2 16384 -kp 8 -no-integrator``, seeds 1 to 3)
  the long loop's slave keeps 45.1 to 45.3 dB of full-duplex ERLE and its
  master 36.6 to 39.0 dB, and the medium loop gives 23.5 to 31.4 dB. The
  phase then still ends wherever acquisition left it, because the detector
  has no restoring force.
- The figures of the next item come from runs of the C model and the
  back-to-back channel alone, with the reference tap at 0.8 of the cursor,
  by a harness that is not kept in the repository, so no make target
  reproduces them.
- With the decision source normalized, its update in DUPLEX_TRAIN settles
  where the residual echo is a few percent of the slicer error, so the
  full-duplex ERLE follows the slicer MSE of training (-25 dB on the short
  loop) and stays below the test's limit of 1 dB under the training ERLE
  even with the phase held.
- The normalized decision update is below half a coefficient LSB for small
  errors: on the medium loop for an error below about -37 dB, on the long
  loop earlier, so the canceller holds there instead of following. The
  model's self-test shows the fixed-point chain 0.42 dB from the
  floating-point chain on its synthetic loop at -66 dB, against 0.35 dB
  before.
- On the long loop the reference tap is clipped to 32, so xf reaches the
  limit of its format (Q4.11) already with 2-PAM symbols and saturates in
  DATA.
- The specification gives no figure for phase wander. The data tests use
  4,096 (1/16 symbol) peak to peak over 3,000 DATA symbols.
- b_1 of the postcursor loop is compared with the models, not with the
  channel's first postcursor (about 0.6), because the T/2 equalizer takes
  part of the postcursor.
- Runs of the floating-point model alone gave a 2-PAM slicer MSE of about
  -38 dB on the short loop, -23 dB on the medium and -11 dB on the long
  loop, whose NEXT tables are only 19 to 23 dB below its channel. The
  medium and long loops may not carry 16-PAM even with a correct design.
- A back-to-back startup takes about 3 minutes of one core. The
  back-to-back tests therefore run once, from a random start state, and
  not a second time as listed.
- In ``b2b_uc1`` only pairs 0 and 1 of each chip have a model, and the
  reference of the work counters takes the state of pairs 2 and 3 from the
  design. An end of pair 2 or 3 that left DATA early would fail only
  ``uc1_updates``, which is listed for every end, so such a run would still
  count as a known failure.
- A known failure's list names the ends that failed in the seed-1 run, so a
  design change that moves a failure to another end fails the step until
  the list is updated.
- The simulator exits non-zero for every failed test, so a crash after the
  testbench's failure line cannot be told from a normal failed end.

Clock offset and loop timing

- The slave's PLL takes the reference pair's acquisition as a frequency. A
  pair is usable as the reference from its first FAR_TRAIN frame, when its
  phase word starts from zero, so the word's move to its lock point drives
  the PLL's error E until the PLL has moved the chip by it. The slave's
  ECHO_TRAIN then raises the hold and freezes the frequency that E gives at
  that time. A segment 2 shorter than the receiver specification's bound
  (section Loop timing) leaves it unsettled. At +100 ppm with the shortened
  startup's ``SEQ_SEG2`` of 300, E was 2,564 at the end of segment 2 against
  6,711 when locked, the slave drifted by about 12,000 words in its
  ECHO_TRAIN, its reference's second acquisition moved it by about 27,000
  words more during the master's final echo training, and 947 to 1,256 of
  about 1,400 beats were wrong on seven of the eight pairs. In
  ``b2b_data_short`` with ``+PLL`` at no offset, E was 26,450 after 1,000
  FAR_TRAIN symbols, the slave drifted 3.4 symbols during its ECHO_TRAIN,
  and 2,415 to 2,748 of the 3,404 beats of every slave pair were wrong. That
  run counted 123,961 samples asked for more than two symbols after the
  newest sample sent, a stricter count than the present one, which looks at
  the response. This is why the PLL model is off unless a test sets an
  offset or ``+PLL``. A lock indication, or a minimum run before a pair can
  drive the PLL, would remove the bound. The reference rule was left
  unchanged.
- A phase word that settles within its wander of the wrap crosses it, and
  every crossing moves the pair's samples by a symbol, which the receiver
  does not follow. A loop starts its word from zero, at the wrap, and the
  PLL returns the reference word to where it started plus its locked error,
  while the other pairs of a chip lock within half a symbol of the
  reference. The PLL model therefore steers the first reference word to half
  a symbol (receiver specification, section Clock offset back to back).
  Before it did, four of eight runs lost a pair at the wrap. With it, two of
  eight runs (the four tests at seed 1, and ``b2b_freq_plus100`` and
  ``b2b_freq_minus100`` at seeds 2 and 3, all from random start) still lose
  one: slave pair 3 settles there in ``b2b_freq_ref_reset`` (21 crossings)
  and in ``b2b_freq_plus100`` at seed 2 (33 crossings), and pair 3 of both
  chips never leaves DFE_EXPORT. The locked error of 6,711 words moves the
  centre of the slave's words by 0.1 symbol, so a pair whose sampling offset
  differs from the reference's by nearly half a symbol still reaches the
  wrap. A second-order PLL, which returns the reference word to half a
  symbol exactly, or a receiver that follows a wrap, would remove it.
- With the reference pair's integrator running, the PLL makes its loop third
  order (receiver specification, section Clock offset back to back). Its
  stability condition needs a detector gain of at least about a fifth of a
  unit pulse's at ``KP`` 12 and ``KI`` 4, and the detector loses gain once
  the equalizer has adapted. On the short loop the offset tests pass, but
  the medium and long loops, where the phase already wanders, were not run
  with an offset. Clearing ``I_EN`` on every pair of a slave would leave a
  second-order loop that is stable at any gain, which the plan does not
  take. ``+NO_INTEG`` does this for a run by hand.
- The shortened startup with ``SEQ_SEG2`` 300 does not carry clean data
  over 2,000 DATA symbols even without an offset. ``b2b_freq_plus100`` run
  without ``+PPM`` and ``+SEG2`` gave 597 and 1,130 wrong beats on slave
  pairs 0 and 3, and pairs left DATA about 1,500 symbols into the run. With
  ``+SEG2=4096`` every pair carries 1,907 or more beats without an error.
  ``b2b_startup`` compares only 600 DATA symbols with the model's decoder
  and checks no payload, so it does not show this.
- A pair whose loop held I as the reference keeps it through its ECHO_TRAIN
  and resumes with it when it returns as the reference, although the PLL
  has taken the offset meanwhile. The offset is then counted twice until
  the loop unwinds I. Clearing I while a pair holds off the reference would
  avoid it.
- The back-to-back testbench gives the model the reference from the slave's
  ``pll_ref_pair_o`` in slot 42, because it has no model of the reference
  rule. The rule is checked cycle by cycle against the top-level
  testbench's own model (``pll_ref_failover``, ``ref_move_order``,
  ``los_ref_move``), which also gives the model the reference.
- The model treats a pair as the reference until the caller says otherwise.
  The model harnesses of ``make b2b-model`` model no PLL and leave every
  pair's integrator running.
- A return to ``REF_PAIR`` takes the pair at its first usable boundary,
  before its loop has locked, so its acquisition drives the PLL and moves
  every pair and the transmitter of the slave.

Data mode at 4 to 6 bits

The short loop does not carry data at 5 or 6 bits per symbol in the model,
and at 4 bits only on the master's pairs. ``make b2b-model`` with
``-bits 3`` to ``-bits 6`` (seed 1) gives the figures below. The DATA error
is y(n) against the far end's level a(n) at the best lag, taken modulo 2, so
it stays meaningful when the slicer's decisions are wrong. The slicer MSE is
within 0.25 dB of the float chain in every run, but at 5 and 6 bits it is
the variance of an error spread evenly over the decision interval (-41 and
-47 dB) and says nothing about the link.

The trellis code needs the DATA error given in the second column. It is the
error at which an event at the code's free distance (11 times the squared
level spacing 2h) has a probability of 10^-6. At that error the tentative
decision, which the equalizer, the echo canceller and the timing loop
follow in DATA, is wrong for about 15 % of the symbols.

===== ========== ============================= =============================
Bits  Needed     Steps of the plan (6 and 8)   Steps 2 and 6
===== ========== ============================= =============================
3     -27.2 dB   -36.1 to -36.3 dB master,     -39.5 to -39.6 dB master,
                 -28.0 to -30.0 dB slave,      -36.3 to -37.7 dB slave,
                 no beat wrong                 no beat wrong
4     -33.2 dB   -35.4 to -35.9 dB master,     -38.5 to -40.8 dB master,
                 -24.5 to -28.7 dB slave,      -35.1 to -37.3 dB slave,
                 1,714 and 2,630 beats wrong   93 and 42 beats wrong on the
                 on the slave                  slave
5     -39.2 dB   -25.6 to -33.9 dB,            -29.0 to -36.3 dB,
                 1,734 to 2,958 wrong          527 to 2,227 wrong
6     -45.3 dB   -27.7 to -35.0 dB,            -34.5 to -38.0 dB,
                 2,590 to 3,115 wrong          1,777 to 2,537 wrong
===== ========== ============================= =============================

The steps are ``RX_FFE_CTRL.MU_SHIFT`` and ``RX_DFE_CTRL.MU_SHIFT``
(``-ffe-mu`` and ``-dfe-mu``), and every run compares 3,352 beats on each
of four ends. Four limits stack up:

- At the plan's steps the cursor at the export is 0.976, which alone leaves
  an error of (g - 1)^2 / 3, or -37 dB, in DATA. Steps 2 and 6 bring it to
  0.999, but they are not taken into the plan: at 3 bits they lose data on
  slave pair 0 of seed 3 (2,524 beats wrong, training MSE -20 dB) and slave
  pair 1 of seed 4 (16 beats wrong), where the plan's steps carry data on
  every end of seeds 1 to 8. Shift 3 or 4 fails one to three of these seeds
  as well, and raising the equalizer step to 2 at the start of DUPLEX_TRAIN
  fails seven of the eight seeds. ``b2b_data_short`` with steps 2 and 6
  passed on seed 1, with the design equal to the model in every compared
  value and a slicer MSE of -35.2 to -38.4 dB on the eight pairs.
- The slave's pairs lose most, because the timing loop moves their sampling
  phase in FAR_TRAIN after their echo training (see the timing loop item).
  With the echo left out (``-ideal-echo``) their training MSE reaches the
  master's.
- With the cursor at 1, the master's DATA error at 3 bits stays at -39.8 to
  -41.9 dB, after 12,000 DUPLEX_TRAIN symbols with the echo left out and no
  NEXT as well as after 30,000 with both, and a lower equalizer step in DATA
  (``-ffe-mu-data``) changes it by 0.3 dB at most. The precoder's taps are
  the limit. A least-squares fit of a fixed 32-tap T/2 equalizer to the
  model's own DATA samples of master pair 0 (steps 2 and 6, DUPLEX_TRAIN of
  12,000 symbols) reaches -40.9 dB with the precoder's taps as exported and
  -51.1 dB with 64 feedback taps left free. The symbol response of the short
  loop through the test shaper keeps -33.7 dB of the cursor's energy beyond
  postcursor 64, the tail of the line transformers' high-pass filters, which
  the equalizer must flatten within its 16 symbols. The LMS finds that
  solution only slowly.
- At 5 and 6 bits the tentative decisions go wrong often enough that the
  equalizer, the echo canceller and the timing loop walk away in DATA. With
  steps 2 and 6, the equalizer frozen in DATA and the echo left out, 5 bits
  still loses 324 to 1,891 beats per end.

The test loops themselves leave room for 128-PAM. The same least-squares
fit, with the feedback taps free, reaches -51.1 dB on the model's samples,
which hold the residual echo, NEXT from one sibling pair, the noise and the
ADC rounding. A minimum-MSE fit from the tables alone, with NEXT from three
sibling pairs, the noise and the rounding, gives -50.1 to -50.2 dB at five
sampling phases across half a symbol. The fits were made with NumPy, on
samples written by a modified copy of the model link, by a script that is
not kept in the repository, so no make target reproduces them.

Use case 1 can therefore not pass on the short loop with the receiver as
specified. A cursor gain step before DFE_EXPORT (every equalizer and
feedback tap and ``RX_FFE_REF`` divided by the measured cursor) lowered the
master's DATA error by 1.5 to 3.4 dB in a trial on a modified copy of the
model link, but the specification gives no cursor measurement, and the error
stays well short of -45 dB. 128-PAM also needs a precoder whose taps are
right to about -50 dB and data-mode updates that do not follow wrong
tentative decisions. Both are changes to the receiver specification that are
not yet made.

Coverage

- The coverage set leaves out the back-to-back tests, whose runs take
  minutes each. The back-to-back testbench builds in Verilator but has not
  been run there.
- ``tx_training_export`` with seed 1 failed in Verilator, whose random
  sequence differs from the simulator's, because it drew a new reference
  pair lost before the release, which the specification left open. The
  specification now names the outcome, and the run passes in Verilator with
  the merged control unit, as do seeds 2 and 5 and ``ref_move_order``, which
  draws the case on purpose. The coverage set still runs seeds 2 and 5 only.
- Verilator merges the points of module instances that have the same
  parameters, so a cover point or line of a per-pair module is hit when any
  pair hits it. The FIFO cover module takes a name parameter to keep the
  DAC and ADC FIFOs apart.
- Verilator 5.052 stopped with an internal fault on a loop over a package
  parameter array of structs in the testbench's classes. The array is now
  a constant.

Top-level testbench

- A single instance has a far end only in ``seq_export_timeout``, where a
  testbench source sends export frames at the ADC. ``FAR_MARKER``, the
  export counters and the rate load are checked only at their reset
  values. The move into DATA by the sequencer is reached only back to
  back, and so are markers with 16 and 17 bit errors
  (``b2b_marker_errors_*``).
- The reference follows the deframer's writes into the precoder staging
  bank at the end of the frame, so a staging-bank read in slots 42 to 47 of
  a frame in DFE_EXPORT or SWITCHOVER is not compared. It does not follow
  the rate load of the first good export frame, so ``seq_export_timeout``
  sends the receive rate in force.
- The reference takes ``HOLD_FAR`` for a header's acknowledge after the
  decision call of the frame that forms the header's first sync symbol,
  where the datapath specification takes it as it is in slot 32 of that
  frame. The two differ only when ``HOLD_FAR`` rises later in that frame,
  which ``seq_export_timeout`` keeps clear of.
- The sequencer's checker has no planted fault that exercises the far-end
  exemption of ``a_mse_check``, and no assertion requires a quiet far-end
  check to return the pair to SILENCE. The existing ones only limit which
  moves are allowed.
- The loss, quiet and onset tests use a 2-PAM test source at the ADC, not a
  far-end transmitter.
- No APB read can complete in the cycle after a write, so the register
  changes that the interface specification places at *t* + 1 after a write
  are seen only from *t* + 2.
- The testbench's APB master completes a read at most every third cycle,
  so the read in the cycle of an event and the read in the cycle after it
  (``ec_saturation_irq``, ``conv_flag_edges``, ``dac_fifo_full``) are made
  on two events of the same kind.
- ``ec_saturation_irq`` saturates the echo canceller only through
  coefficients written at the rails. The test loops keep the sum of the
  coefficients below 2, and no test drives saturation through the
  adaptation alone.
- The decision scoreboard pairs every pulse with the model's values of its
  frame, but checks the slot only for y, a and e, the staging writes, the
  export events and the growths. z, the error and the filtered symbols are
  checked by frame. No run with a planted extra pulse has shown that the
  scoreboard catches it.
- The testbench's model of the timing reference moves the reference when
  the pair in use was not usable in slot 47 but is usable again right after
  the boundary and another pair is a candidate. The design keeps the pair,
  as the interface specification states, so a test that reaches this case
  fails on ``pll_ref_pair_o`` and ``pll_ref_hold_o``. The model also does
  not follow a change of ``REF_PAIR`` on a slave chip and reports one as a
  testbench error, so the tests avoid it. The bound checker of the global
  registers asserts the specification's rule for it, but no test drives it.
- The reference of ``pll_phase_o`` cannot give Theta(n) in slot 45 of a
  frame whose ``PAIR_CMD.RESET`` completes in slot 44, because the model's
  call of that frame is not made. ``rx_payload_reset`` therefore keeps the
  phase word at zero (``RX_GAIN`` zero, echo canceller frozen), and
  ``rx_overrun_timing`` writes its reset in slot 38.
- ``CNT_TX_UNDERRUN`` is not checked after a ``CLEAR_COUNTERS`` in slot 31
  or 32 of an underrun frame until the next clear, although the interface
  specification now orders the two (the count survives a clear in slot 31
  and is dropped by one in slot 32).
- The receive reference's guess of a frame's beat from the model's call of
  the frame before is not exercised in data mode entered through the far
  end's marker, which only the back-to-back tests reach. Its slot-47
  comparison with the model's beat would report a wrong guess.
- The decision scoreboard does not check an FFE or DFE read that completes
  in slots 0 to 10 unless a snapshot holds the set, and the model is not
  exact for a window write between a tap's update and its read while the
  loop runs. The tests write the windows only while the loops hold.
- A read that waits for a snapshot, or an echo-window access that waits
  for its row, when a pair reset begins cannot be made through the single
  APB port. The echo case is checked only by the echo canceller's unit
  testbench.
- ``rx_path_metrics`` counts ties and wraps in the model, which the design
  matches growth by growth, but reads no internal metric of the design.
- The transmitter checker's assertions on the acknowledge pulse, the export
  bank load and the deframer write see real cases only in the back-to-back
  startup tests.
- The model makes the equalizer update with e(n) using the
  ``RX_FFE_CTRL.MU_SHIFT`` committed at the boundary after frame n, where the
  receiver specification takes the value that stands in slot 47 of frame n.
  No test commits a new mu_f while the equalizer adapts, so no run shows the
  difference, and a design fault of that kind would pass. For the feedback
  step the model takes the value of frame n, and ``rx_dfe_mu_commit`` tests
  it.
- ``rx_dfe_mu_commit`` commits mu_b only in frames whose update is written.
  A design that keeps the mu_b of the last written update across a skipped
  one (a snapshot of the feedback equalizer or a guard) would pass it and
  the model's self-test.
- Every new run of data mode in ``mon_growth_hold`` starts with a manual
  commit of DATA, so a growth clear at the entry into DATA is not told apart
  from the clear in the first frame with ``RX_DATA`` set. No test reads
  ``MON_PM_GROWTH`` around the far end's marker. The back-to-back tests,
  which alone send a marker, print the monitor but do not compare it. A
  design that cleared the average one frame after the marker's frame would
  pass. The two differ only for a read from slot 45 of the marker's frame to
  slot 44 of the next, after an earlier run of data mode.
- No test commits a change of these settings while the loop that uses them
  runs: ``RX_FFE_CTRL.REF_TAP`` and ``RX_FFE_REF``, ``RX_TIMING``, the NLMS
  settings while updates are written, ``EC_CTRL.FREEZE``,
  ``RX_FFE_CTRL.START`` and ``SEQ_GUARD`` near the symbol that uses them.
  ``RX_DC`` is never written, so only its reset value is exercised. The model
  takes each of them in the frame that the specification gives.
- The trellis decoder's unit tests see a wrong start metric only at
  14,304 or below (``vit_start``). A value above it changed no output in
  the searches, so it can be found only by reading the path metrics, which
  the decoder's ports do not show. The model's self-test checks the model's
  start values.

Design

- A ``SHP_SWAP`` or ``PRE_LOAD`` request that is pending when a
  ``PAIR_CMD.RESET`` write completes in slot 47 still acts at that frame
  boundary, one cycle before the pair reset clears the bank state. The
  interface specification says that the request is dropped. The end state
  is the same, because the reset returns both banks to their reset values,
  but the swap or load is visible for one cycle.
- A write to the export bank that completes in slot 47 of the last frame
  before DFE_EXPORT completes without an error, but the export load at the
  same edge overwrites it.
- ``EXPORT_STATUS``, ``RX_PHASE`` and the other decision-unit status reads
  return their reset values from the second cycle of a pair reset, one
  edge later than the receive payload port. The interface specification
  gives no cycle for them.
- The chip has no lock flag for the timing loop, so the reference move
  takes the candidate that has been usable longest (its loop has run
  longest) as the pair that locked first.
- A pair that misses the far end's marker (more than 16 of its 128 bits
  wrong) stays in SWITCHOVER until ``SEQ_EXPORT_TIMEOUT`` and then enters
  FAIL. There is one marker, and the failed pair needs a ``PAIR_CMD.RESET``
  to leave FAIL. The far end, already in DATA, leaves it through its loss
  detector once the failed pair is silent. ``b2b_marker_errors_*`` show this
  with 17 bit errors, and that a marker with 16 is found.
- One echo canceller is about 110,000 cells per pair (``make synth``), so
  the layout must run at reduced ``LANES``. The carry-save rows account for
  about 24,000 of them. The feedback equalizer is about 20,000 cells per
  pair, and the decoder keeps its 49-symbol store in flops.
- A SWITCHOVER set through ``MODE.MANUAL`` from a state other than
  DFE_EXPORT goes on from the export count of the pair's last export, so
  its export timeout can come early. The startup specification defines the
  count only from the entry to DFE_EXPORT. The model starts it at 0, and no
  test makes such a commit.
- A slave that arms while the sequencer is stopped and hears its first
  symbol with energy before the sequencer runs stays armed, and moves at
  the first boundary with energy once it runs. The startup specification
  does not say whether a symbol with energy in a stop counts as the onset.
- A failed pair sends zero symbols from its first FAIL frame, but its DAC
  port carries the shaper's tail of the earlier symbols for up to 23 more
  symbols. The startup specification calls the pair silent from then on
  and gives no cycle at which the port itself reaches zero.
  ``seq_export_timeout`` checks the silence through a shaper that passes
  x(n) straight to the DAC.
- A master whose quiet count reaches 2 x ``SEQ_QUIET`` while the sequencer
  is stopped, and which then hears energy, neither moves nor fails with
  cause 1 once the sequencer runs, until the line is quiet for 2 x
  ``SEQ_QUIET`` symbols again. The design and the model read "has reached
  the figure of its role by then" as reached at any time in that SILENCE.
- The 55 dB ERLE target is met with about 1.7 dB of margin
  (``ec_erle_medium``, pair 2, 56.71 dB, ``make test``), 1.0 to 2.9 dB below
  the generator's least-squares bound.

Synthesis and layout

- The worst paths of ``make synth`` run from the control unit's pair reset
  flag into its 32-bit event and segment counters (-2.09 ns in the netlist
  timing, 33 levels), then through the timing loop's early multiply
  (-1.92 ns, 45 levels). Thousands of endpoints are still negative.
- Synthesis builds an adder as a carry chain whenever its own estimate
  calls the clock met, and none of its options selects the adder form. The
  synthesis script lengthens register-to-register paths by 15 % in the
  estimate instead (tools/README.rst, Adders).
- Each block of ``make pnr`` gets the same input and output delays (3.0 ns
  maximum, 0.3 ns minimum, -0.3 ns minimum for outputs), so a path between
  two units is timed as two halves with an assumed budget. The worst path
  of the transmitter in synthesis runs from ``coef_req_i`` through logic to
  ``coef_rsp_o`` within the unit.
- The equivalence proofs of ``make pnr`` run in the checker's replace mode,
  in which registers can start in any state that serves the proof, so they
  do not show that the reset behaviour is equal.
- Hold slack at the fast corner is 0.13 to 0.19 ns on every block, below
  the hold margin of 0.2 ns that the flow aims at, though positive.
- The receive FIFO of the decision unit clears on the pair's next-state
  reset flag, which comes from the APB write decode in the control unit.
  The block layouts time this path as two halves with the assumed port
  budget, and it is not among the ten worst paths of ``make synth``.
- ``make gls`` simulates no timing (no SDF, cell models without specify
  blocks), and the netlist it builds with the units' ports kept misses the
  clock in synthesis and relaxes it, so it checks the function only. By
  default it runs two tests (``tx_underrun``, ``ec_counters``) once each,
  without the random-start pass. Thirteen more tests passed once by hand
  on such a netlist of an earlier revision.
- The gate-level top (``dv/gls/mz_gls_dut.svh``) repeats the port list of
  ``mz_top`` and names the observation points of four pairs one by one, so
  a new port or observation point must be added there too.
- The SRAM macro's pins lie mostly off the routing track grid (4 of 150 on
  it, by the macro placer's warning). Routing still ended with no
  violation.

Link rates and the timing detector

- By the rate rule of the test loop specification the short loop carries
  5 bits (its bound, -48.1 dB, misses the 3 dB margin of 6 bits by
  0.2 dB), the medium loop and the new reach loop 3 bits, and the long loop
  none (``make loops``). Use case 1 asks for 128-PAM (6 bits) on the short
  loop, above the rate that the rule gives it.
- The floating-point chain does not carry 5 bits on the short loop: 16 of
  32 ends miss it even at the reset segment lengths, and one end misses it
  at its best fixed phase. The reach loop does not carry 3 bits in the
  model even at its best fixed phase (-25.0 to -27.1 dB against a need of
  -27.2 dB). These come from ``make b2b-model B2B_MODEL_PROGRAM=timing``
  with seed 1 only.
- No timing detector studied on the floating-point model (the present one,
  the reference path, the tap balance with leakage and the slicer error
  gradient) gives one lock point within 1 dB of the best fixed phase on
  every loop (receiver specification, Detector study). The design keeps the
  present detector.
- With the shortened segments of the tests, the medium and reach loops
  reach only -19 to -24 dB at any fixed phase, with or without NEXT, so the
  training length is the limit there, not the timing loop.
- Training misconverges from some starting phases with the phase held as
  well (short loop from 5/8 of a symbol with shortened segments, medium
  loop from 7/8 and held at 5/8 at the reset lengths). The cause is not
  found.
- No back-to-back test uses the reach loop yet.
- The detector study covers seed 1 only and two pairs per chip, so NEXT
  comes from one sibling pair.

Proofs and mutants

- ``make ci`` took 58 to 66 minutes on 8 cores in the last runs of
  ``.ci/run``, where half an hour is the aim, with its steps one after
  another. The steps now run side by side in one pool of ``JOBS`` slots,
  and ``.ci/run`` took 41 minutes (2,480 s) on 8 cores in this form, above
  the aim, with ``test`` (2,442 s) and ``coverage`` (2,402 s) the longest
  steps. The summed processor
  time of its runs is estimated at 217 to 251 minutes, so on a machine with
  2 cores the run is expected to take 109 to 126 minutes, close to or above
  the 2-hour limit of CI (verification document, section Continuous
  integration). The top-level tests (62 minutes, half of it the random-start
  pass), the back-to-back tests (49 to 83 minutes, 9 of their 22 runs known
  failures) and the mutants (52 minutes) take most of it. Only a change of
  what the checks run, such as fewer random-start runs or a shared baseline
  for the mutants and ``make test``, can bring it well inside the limit.
- Every run's time limit is wall-clock time. The slots keep ``make ci`` from
  loading the machine beyond ``JOBS`` runs, but not other jobs on the same
  machine. In a run of ``make ci`` with the steps one after another and
  ``JOBS=8`` on a machine loaded by other jobs to a load average of 30 to
  86, the first eight back-to-back runs all reached the 600 s limit, and
  each run counts as failed.
- The proof mz_tcs_pm_spread proves the spread bound of 5B at every symbol.
  The tighter bound of 4B from the fifth symbol on is checked in simulation
  by the decoder's checker only.
- mz_tcs_pm_spread took 562 s of wall-clock time for its eight tasks, two at
  a time, and mz_rx_schedule 316 s since it takes the whole decision unit,
  both on a loaded machine. mz_nlms_divisor took 589 s in the same run, and
  1,085 s in a later ``make formal JOBS=2`` on a machine loaded to a load
  average of about 35. On a busier machine these can reach the runner's
  time-out of 3,600 s, which counts as a failure.
- The proofs of mutants m013 and m017 take about 470 s of processor time
  each, and on a busy machine up to 670 s of wall-clock time. With other
  jobs loading the machine to a load average of 20 to 45, m017 reached the
  runner's former limit of 1,800 s in a run of ``.ci/run``, so the limit is
  now 3,600 s. A proof that reaches the limit counts as a failure. The echo canceller's miter was checked with a planted fault by
  hand, but that fault is not recorded.

Readings of the specification taken by the model
-------------------------------------------------

- sigma(n - k) is +1 only for a(n - k) = +0.5, and a cleared decision
  history counts as -0.5.
- The sync search window can hold bits received before the pair entered
  DFE_EXPORT.
- After ``FAR_MARKER`` the deframer stays in POSITION.
- With ``RX_TIMING.I_EN`` clear, I(n) is forced to zero.
- The export bank load at the boundary into DFE_EXPORT takes the feedback
  taps before the update with the last DUPLEX_TRAIN error.
- The floating-point model leaves out snapshots.
- A commit with ``MODE.MANUAL`` set that keeps the pair's state restarts
  neither ``SEQ_COUNT`` nor the quiet count. ``seq_manual_segment`` checks
  ``SEQ_COUNT`` on this reading, and ``seq_silence_stop`` stops checking
  ``SEQ_COUNT`` after a commit of manual SILENCE in SILENCE. The model
  leaves the symbol of that commit's frame out of the quiet count but
  counts it in the loss count of DATA. No test depends on either.
- The loss count goes on in DATA while ``MODE.MANUAL`` is set, as it does
  with ``ENABLE`` clear, and only the move out of DATA waits for the
  sequencer to run. The startup specification says that manual mode stops
  loss detection without saying whether the count stops. No top-level test
  tells the two readings apart.
- A state set by hand shows its later segment in ``SEQ_STATUS.SEGMENT``
  once ``MANUAL`` is clear, also while ``ENABLE`` is still clear. The
  startup specification says that a stop keeps the segment the pair was
  in, which for a state set by hand reads 0. No test reads it there.
