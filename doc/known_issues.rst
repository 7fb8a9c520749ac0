Known issues
============

This list holds every feature not yet built, every test that fails, every
target not yet met and every weakness found so far, each with its reason.
A figure names the make target that measured it.

Features not yet built
----------------------

============================================ ===================================================
Item                                         Reason and present behaviour
============================================ ===================================================
Decision unit at the top level               Built with the trellis decoder inside it. The
                                             control unit does not yet open the DFE window, take
                                             ``RX_DATA_INDEX`` for the indexed commit, or load
                                             ``RATE.RX_BITS`` on the rate-load event.
Sequencer, snapshots and monitors            Built. The back-to-back startup tests drive the
                                             sequencer from IDLE to DFE_EXPORT, and every state
                                             change agrees with the sequencer model. Snapshots
                                             and the loss of far-end signal are checked by
                                             ``snap_reads`` and ``los_ref_move``.
Layout (``make pnr``)                        Not built. Only synthesis has been run.
============================================ ===================================================

Tests that fail
---------------

These top-level tests fail against the present design and are listed in
``dv/tests/known_failures.list``, so ``make test`` reports them without
failing. Each was read against the specification, which decides that the
design differs.

============================== ====================================================
Test                           Reason
============================== ====================================================
``seq_regs``                   After a global reset, pair 0 on the loud ramp
                               (seeds 1 and 5). Expected ``SEQ_STATUS.ENERGY`` set
                               in slot 45 of frame 3, whose slot-44 update brings
                               ``MON_PWR_ED`` to 0x00d7bcac, above
                               ``SEQ_ED_LEVEL``. Seen: ENERGY clear in slot 45 and
                               set in slot 47 of that frame, so the flag lags the
                               monitor.
``tx_data_index``              ``TX_DATA_INDEX`` keeps the length of the run
                               through the first frame after a DATA run.
============================== ====================================================

Failing tests
-------------

======================== ==========================================================
Test                     Reason
======================== ==========================================================
``rx_decision_echo``     The equalizer, timing loop and decision unit are shells
                         whose outputs are zero. The decision scoreboard sees no z,
                         decision, error, filtered-symbol or growth pulse, a phase
                         word of zero where the model's Theta has moved, no receive
                         beat, and the FFE and DFE windows answer with an error. The
                         echo estimates then differ from the model too, because the
                         model's decision deltas use its own e(n).
======================== ==========================================================

========================= ==========================================================
Test                      Stimulus, expected and seen
========================= ==========================================================
``reset_mid_traffic``,    ``PAIR_CMD.RESET`` written while the pair's timing loop
``adc_fifo_errors``,      has moved the phase word (for example pair 2 of
``pll_ref_failover``      ``reset_mid_traffic`` with seed 1, reset written in frame
                          314 slot 11). Expected: ``pll_phase_o`` zero from the
                          first cycle of the reset, as every other output of the
                          pair but the DAC port. Seen: the old word (``0xff33``) in
                          that first cycle, zero from the next.
``snap_reads``,           Random feedback taps written through the window in IDLE,
``coef_resets``           where the loops hold (``snap_reads``, seed 1, tap 46
                          written in slot 19 of frame 29, the slot in which the sum
                          reads taps 45 to 48). Expected: S(29) without the write.
                          Seen: y(29) differs from the model by exactly b_46, so
                          the write is part of S(29). ``coef_resets`` shows y(n)
                          apart from the model after such writes too, and was not
                          traced further.
``seq_regs``              Seed 5, a global reset in mid-test. Expected by the
                          model: ``SEQ_STATUS.ENERGY`` set in a read in slot 45 of
                          frame 3. Seen: clear. The test fails the same way without
                          the decision references, and it is not yet decided
                          whether the design or the testbench's reading of the
                          monitor update is wrong.
========================= ==========================================================

Targets not met
---------------

================================== ========================= ===================================
Target                             Best figure               Reason
================================== ========================= ===================================
96 MHz at the slow corner,         -1.31 ns worst setup      Measured by ``make synth``, with
full design                        slack (synthesis          wire loads estimated for the whole
                                   estimate); -2.24 ns in    die, on the design without the
                                   the last run              decision unit and the sequencer,
                                                             which add area and paths. The
                                                             one-pair build meets the clock with
                                                             0.23 ns to spare
                                                             (``make synth-reduced``). In the
                                                             last full run the worst path takes
                                                             13.10 ns, of which 7.44 ns are cell
                                                             delay and 5.67 ns the wire-load
                                                             estimate. Every multiply starts at
                                                             flops, and the first multiply
                                                             stages of the echo lanes and the
                                                             step control end in carry-save
                                                             rows. The worst paths left are
                                                             single carry-propagate additions:
                                                             the echo lane's product and
                                                             accumulation, the reciprocal's
                                                             final shift, and the receiver's DC
                                                             removal, which reads its shift from
                                                             the control unit's registers across
                                                             the unit boundary. The figure moves
                                                             by up to 0.9 ns between runs of
                                                             nearly the same design.
Line and branch coverage in CI     97.3 % line and 98.2 %     Measured by ``make coverage``, which
96 MHz at the slow corner,         -2.17 ns worst setup      Measured by ``make synth`` with
full design                        slack (synthesis           wire loads estimated for the whole
                                   estimate); -1.99 ns in     die. Two rounds of pipelining
                                   one intermediate run       (index commit, counters,
                                                              reciprocal operands, echo row
                                                              control, DC update) brought it from
                                                              -3.23 ns. The worst path left is
                                                              the echo lane's first multiply
                                                              stage behind the per-lane clear
                                                              gating. The frame timer's slot
                                                              still fans out to all pairs from
                                                              one flop.
Line and branch coverage in CI     97.8 % line and 98.5 %     Measured by ``make coverage``, which
                                   branch                     is not yet in CI because not every
                                                              unit runs at the top level. The test
                                                              plan's cover points will be written
                                                              as covergroups once every unit runs
                                                              at the top level. In the last run
                                                              ``tx_long_jitter`` ran past its
                                                              600 s limit on a busy machine, so
                                                              the target failed. The figure
                                                              includes that test, run again by
                                                              hand with the same image and a
                                                              limit of 3600 s.
================================== ========================= ===================================

Tests that fail
---------------

The back-to-back tests are listed in ``dv/tests/known_failures.list``. On
the integrated design they agree with the fixed-point model in every
compared value (x, dg, residual, z, y, a, e, xf and ``pll_phase_o`` on pairs
0 and 1 of both chips) and with the model's decoder in every beat, so the
failures below are in the bring-up, the model or a reading of the startup
specification. Only ``b2b_data_short``, ``b2b_startup``,
``b2b_duplex_short`` and ``b2b_l1_frame0_to_slave`` were run with seed 1
after the reference tap was corrected. The others were not rerun, and their
entries say so.

=========================== ==========================================================
Test                        Stimulus, expected and seen
=========================== ==========================================================
``b2b_startup``             Sequencer startup of both chips, seed 1. Expected: every
                            pair in DATA, in the same frame as the sequencer model.
                            Seen: every pair reaches DATA, but the design enters it
                            one frame before the model (slave pairs 0 and 1 in frame
                            12,919, the model in 12,920, master pair 1 in 12,948
                            against 12,949). All earlier states agree. The startup
                            specification moves the pair at the frame boundary
                            after its transmitter sends DATA symbols and its
                            receiver is in data mode. On slave pair 0 the model
                            sends DATA symbols from symbol 12,917 and its receiver
                            is in data mode from symbol 12,919, the one after the
                            marker, so it moves at the boundary that ends frame
                            12,919. The design moves at the boundary that ends
                            frame 12,918, when the marker has been found but no
                            symbol has yet been received in data mode. The model
                            follows the plain reading, so the design is taken to
                            be one frame early.
``b2b_data_short``          Manual bring-up with NEXT, 3 bits per symbol. Expected:
                            beats equal to the far end's payload and a phase
                            wander below 4,096. Seen: training converges on seven
                            of eight pairs (1,000 of 1,000 model decisions right
                            at a lag of 33 symbols), while slave pair 0 stays at
                            75 %. In DATA the slicer MSE is -28.8 dB on every pair,
                            which is the MSE of a uniform error at 3 bits, and 27
                            to 87 % of the beats differ from the payload. Five
                            phase words wander by 5,870 to 46,718. The design
                            equals the model and its decoder throughout.
``b2b_duplex_short``        Manual bring-up with NEXT. Expected: the full-duplex ERLE
                            within 1 dB of the training ERLE. Seen: it falls from
                            43 to 48 dB at the end of echo training to 14 to 16 dB
                            in DUPLEX_TRAIN on every pair, and the DUPLEX_TRAIN
                            slicer MSE is -25 dB (-12 dB on slave pair 0, which
                            misconverges). The design equals the model. This loss
                            of echo cancellation under the decision-directed
                            update is the likely reason why DATA fails in
                            ``b2b_data_short``.
``b2b_l1_frame0_to_slave``  Startup with the far end's export frame 0 corrupted
                            on the way to the slave. Seen: 24 symbols are
                            corrupted, the slave receives one bad and four good
                            export frames and reaches DATA, and the only failure
                            is the early entry into DATA of ``b2b_startup``.
Other ``b2b_*`` tests       Not rerun since the reference tap was corrected.
=========================== ==========================================================

Weaknesses found
----------------

- The back-to-back testbench sized the reference tap from a symbol held
  over four DAC samples. On the short loop that peak is 0.460 of full scale,
  and through the test shaper it is 0.191, so the cursor sat near a quarter
  of the 2-PAM level. The decision-directed training then started from a
  closed eye (62 to 76 % of the model's decisions right in FAR_TRAIN, about
  53 % once the feedback equalizer ran), and no export frame was found. The
  peak is now taken through the test shaper (reference tap 4.180 instead of
  1.740), and on segments of 3,000, 3,000 and 2,000 symbols every model
  decision of pairs 0 and 1 is right from DUPLEX_TRAIN on. The reset value
  of ``RX_FFE_REF`` (1.0) is too small for the short loop for the same
  reason, so firmware must set it from the loop.
- A closed-eye start is not detected by any check before DFE_EXPORT. Each
  end now reports the share of right model decisions every 1,000 training
  symbols, but no test fails on a low share.
- The ERLE check of the startup specification compares the monitors
  ``MON_PWR_D`` and ``MON_PWR_R``. In the back-to-back short loop without
  NEXT, the model's monitors give only 6.5 to 6.8 dB after the slave's
  3,000-symbol final echo training (0.1 to 3.4 dB with NEXT and 2,000
  symbols), far below the 45 dB of the reset value of ``SEQ_ERLE_MIN``. The
  startup tests set ``SEQ_ERLE_MIN`` to 1 and ``SEQ_MSE_MAX`` to -12 dB, so
  these two checks are not tested against their reset values.
- A marker with more than 16 errors is not found, and the specification
  gives no second marker, so the receiving end never enters data mode and
  fails with cause 4 while the far end is already in DATA. The L1 tests
  therefore give the marker 12 errors and do not drop it whole.
- The drop tests take the far end's symbols from the model's transmitter,
  so only pairs 0 and 1 are dropped, and the drop window assumes a loop
  delay of four symbols, where the measured lag from the far end's symbol
  to the model's decision is 33 symbols. In ``b2b_l1_frame0_to_slave`` the
  burst of 24 symbols still turned export frame 0 bad, as intended.
- The rate change test (``b2b_l2_rate``) and use cases 1 and 4
  (``b2b_uc1``, ``b2b_uc4``) are written but have never reached DATA, so
  their checks after the startup have not run. Use case 4 reads only the
  first 16 echo taps of each phase of the snapshot, and it does not check
  the beats of the pair that changes, whose far end is not in the model.
- Use case 1 runs 2,000 DATA symbols in CI. The required 40,000 symbols
  (``+FULL``) would take about 10 minutes of one core on their own, beyond
  the CI budget. Its MSE has not been measured, because the link does not
  come up, and it runs without NEXT unless ``+NEXT`` is given.
- A full startup test runs about 12,000 frames, about 3 minutes of one
  core when the machine is idle, and the loss tests nearly twice that once
  the link comes up. Fourteen such tests, each run twice, add about
  85 core-minutes to ``make test``.
- No APB read can complete in the cycle after a write, so the register
  changes that the interface specification places at *t* + 1 after a write
  (``IN_RESET``, the cleared flags and counters) are seen only from *t* + 2,
  where the start flags and ``TX_DATA_INDEX`` also change. The reference
  outputs and ``irq_o`` are compared in every cycle.
- No top-level test reaches an echo saturation, so ``IRQ_STATUS.SATURATION``
  is checked only as zero. The cycles of ``ADC_OVER``, ``ADC_UNDER`` and
  ``DAC_UNDER`` are checked through ``irq_o`` and reads at random slots, with
  no read placed at their edges.
- In the first frame after a run of transmit DATA symbols ends,
  ``TX_DATA_INDEX`` still shows the length of the run, where the datapath
  specification gives zero. It is zero from the next frame on
  (``tx_data_index``).
- On a slave chip that has moved the reference away from ``REF_PAIR``, a loss
  of the pair in use moves the reference back to ``REF_PAIR`` whenever that
  pair is usable, even outside DATA and with ``REF_AUTO`` clear. The interface
  specification names only the lowest-numbered pair in DATA as the target.
- The 55 dB ERLE target is met with about 1.7 dB of margin
  (``ec_erle_medium``, pair 2, 56.71 dB, measured by ``make test``). The test
  shaper no longer clips, and every figure stays 1.0 to 2.9 dB below the
  generator's least-squares bound, which includes the noise (Verification,
  section Measured ERLE).
- One echo canceller is about 112,000 cells per pair (``make synth``), well
  above the plan's estimate of 50,000, so the layout must run at reduced
  ``LANES``. The carry-save rows of the lane products account for about
  24,000 of them.
- The transmitter's acknowledge pulse, export bank load and deframer write
  are asserted in the transmitter checker. It has not been checked which
  tests reach an export frame with the acknowledge set or a deframer write,
  so those assertions may not yet have seen a real case.
- An echo-window access is taken in the slot that equals its row. This
  compare of the shared slot count enables the access registers and is left
  in place, because the row comes with the request.
- An echo-window access that is waiting when a pair reset begins is aborted
  by a path that cannot be reached through the single APB port, so it is
  checked only by the unit testbench's reset tests.
- The trellis decoder's unit tests do not see a start metric of 16000 in place
  of 16256. The model's self-test checks the start values.
- The decoder keeps its 49-symbol store in flops, about 62 % of its area.
- The miters of the mutant proofs are shown to fail on a planted fault that
  changes the function. The receiver front end's miter (m021 and m022)
  refutes the echo estimate added in place of subtracted, with a
  counterexample at step 49 that the step control's outputs show. That run
  used the proof script by hand and took 502 s. Through ``make
  mutant-proofs`` on a busier machine the same check reached the runner's
  900 s limit and counted as failed. The echo canceller's miter failed the same check,
  run by hand, but its planted fault is not recorded, so that check cannot be
  repeated.
- The receiver specification defines sigma(n - k) as +1 for a(n - k) = +0.5
  and -1 otherwise. The model takes this literally for every past decision,
  so in the 64 symbols after data mode ends a tentative decision other than
  +0.5 counts as -1, and so does the zero history after a reset. A design
  that keeps only the sign of a would differ there.
- The model's sync search compares the last 32 descrambled bits, which can
  include bits received before the pair entered DFE_EXPORT. The
  specification does not say whether that window is cleared at the entry.
- After ``FAR_MARKER`` the model leaves the deframer in POSITION and stops
  it. The specification does not give the ``DEFRAMER`` field after the
  marker.
- With ``RX_TIMING.I_EN`` clear the model forces I(n) to zero rather than
  holding it.
- The export bank load at the boundary into DFE_EXPORT takes the feedback
  taps as they are at that boundary, before the update with the last
  DUPLEX_TRAIN error, which is written in slots 0 to 7 of the first
  DFE_EXPORT frame. The model gives that value when read after the decision
  call of the last DUPLEX_TRAIN frame.
- The model applies an FFE or DFE window write at once. The testbench hands
  it over around the decision call by the tap's update and read slots, which
  is exact except for a write after the tap's update and before its read
  while the loop runs, where the model's sum adds that frame's step to the
  written value. The tests write the windows only while the loops hold.
- The floating-point model leaves out snapshots, so the data-mode MSE figure
  must be measured without them.
- In ``make synth-reduced`` the monitors' power update is the worst path of
  the netlist before repair (-1.92 ns, a 32-bit ripple adder behind the
  update enable), ahead of the echo lane (-1.79 ns). The synthesis estimate
  of the same run meets the clock with 0.34 ns to spare.
- The proofs of m013 and m017 need about 460 s of processor time each. On a
  machine shared with other jobs, one run of ``make mutants`` stopped both at
  the runner's limit of 900 s of wall-clock time, and both passed when run
  again alone with the same scripts, in 33 minutes.
- The spread bound of the trellis decoder's path metrics (receiver
  specification, section Trellis decoder) is not proved. A proof of the
  add-compare-select on free branch metrics of at most 8128, with an
  unwrapped copy of the metrics, did not close. Bounded runs to four symbols
  and k-induction over eight symbols stayed undecided after several minutes
  with Yices, Bitwuzla, Boolector and ABC (pdr and bmc3). The proof
  mz_tcs_pm_compare therefore holds only for metrics closer than 2^16, and
  the bound itself is checked in simulation only, by the decoder's checker in
  the Viterbi unit testbench.
- The receive schedule proof (mz_rx_schedule) joins the decision unit's mode,
  slicer and feedback equalizer in its own proof top, because the decision
  unit's top is a placeholder. Once that top is built, the proof must use it.
  Its simulation checker bound to ``mz_tcs`` checks the slot, the single
  pulse and the error of the decision, but not that a decision follows every
  z(n), which fails on the placeholder. The feedback equalizer's slot
  properties have no simulation checker yet, because no testbench compiles
  that module.
- Eight of the thirty mutant rows are not drawn yet. They belong to the
  decision unit and the sequencer, which are not built.
- The top-level testbench runs the decision model on every pair and feeds
  the sequencer model its e(n), growth, data mode and export flags. With no
  far end, the export flags stay clear, so ``HOLD_FAR``, ``FAR_ACK``,
  ``FAR_MARKER``, ``ACK_SENT``, the export counters, the header's acknowledge
  and the rate load are checked only at their reset values on a single
  instance. The sequencer's export entry (the export bank loaded from the
  feedback coefficients), the MSE check, the export timeout, and the moves
  to SWITCHOVER and DATA are in the model and its self-test, but no
  top-level test reaches them. The receive half of ``COMMIT_AT_INDEX`` is
  tested in manual DATA only.
- ``rx_path_metrics`` sees no tied best state while y(n) is held at zero,
  only while the noise runs. The ties and wraps it counts are the model's, which the
  design matches growth by growth and beat by beat, but no internal metric of
  the design is read.
- The decision scoreboard cannot check a DFE or FFE read that completes in
  slots 0 to 10 unless a snapshot holds the set, because the updates with
  e(n - 1) run in those slots.
- A read that waits for a snapshot when a pair reset begins cannot be made
  through the single APB port, as with the echo window, so its abort is not
  checked.
- The loss, quiet and onset tests use a 2-PAM test source at the ADC, not a
  far-end transmitter through a channel.
- At the hand-over from a manual state, the testbench starts the quiet and
  loss counts at zero, which the startup specification does not state (the
  verification document, section Rules settled by the testbench).
- A sequencer or monitor read in slots 45 to 47 of the frame of a pair reset,
  issued before the reset write, is left unchecked, because the reset drops
  the monitor update of that frame.
- The back-to-back testbench runs the fixed-point model on pairs 0 and 1 of
  each chip only, because the model holds four pairs. On pairs 2 and 3 the
  MSE reference is the testbench's float equalizer, which takes the
  design's residuals, so there a fault of the front end or echo canceller
  is not found, and their receive beats are checked against the far end's
  payload only.
- The echo training of the back-to-back tests is shortened to 6,000
  symbols, below the 30,000 of the ERLE target, so their ERLE figures are
  not the target's.
- The specification gives no figure for phase wander. The data tests use a
  limit of 4,096 (1/16 symbol) peak to peak over 3,000 DATA symbols.
- b_1 of the postcursor loop is compared with the models, not with the
  channel's first postcursor (about 0.6). In a run of the float model alone
  on the tables, the T/2 equalizer took part of the postcursor and b_1 ended
  between 0.2 and 0.35.
- The data tests enter DATA on both chips at one boundary with the
  precoders loaded through the staging bank, without SWITCHOVER and the
  export handshake, and the receive sink never takes a beat in slot 45.
- In runs of the float model alone on the tables, with the bring-up's steps,
  NEXT, one fixed sampling phase and 8,000 training symbols, the 2-PAM
  slicer MSE reached about -38 dB on the short loop, -23 dB on the medium
  loop and -11 dB on the long loop. Without NEXT the long loop stayed near
  -11 dB, so its limit is the equalizer's convergence as well. The medium
  and long loops are then too weak for error-free 16-PAM, so their
  data tests can fail on the payload check even with a correct design. The
  NEXT tables of the long loop are only 19 to 23 dB below its channel.
