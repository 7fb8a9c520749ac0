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
Equalizer and timing loop                    Specified in the receiver specification, not built.
                                             ``pll_phase_o`` stays zero, and the echo canceller's
                                             filtered symbols are tied to zero.
Decision unit (feedback equalizer, slicers,  Specified, not built. The receive payload port
export receiver, receive payload FIFO)       stays idle, and the
                                             slicer error into the step control is tied to zero,
                                             so the decision-directed echo update (full-duplex
                                             states) writes unchanged coefficients.
Trellis decoder in the top level             The decoder is built and passes its unit testbench,
                                             but it is not yet instantiated in the decision unit.
FFE and DFE windows                          Mapped and passed to the receiver and decision unit,
                                             which answer them once they are built. Until then
                                             an access to them waits without end.
Decision unit at the top level               Built with the trellis decoder inside it, but the
                                             equalizer gives it no z(n), so no top-level test
                                             reaches it and its outputs stay idle. Until the
                                             model and the top-level tests cover it, its
                                             arithmetic has been checked only against a
                                             throwaway harness and its bound checkers. The
                                             control unit does not yet open the DFE window, take
                                             ``RX_DATA_INDEX`` for the indexed commit, or load
                                             ``RATE.RX_BITS`` on the rate-load event.
Layout (``make pnr``)                        Not built. Only synthesis has been run.
============================================ ===================================================

Tests that fail
---------------

These tests fail against the present design, each for the reason given,
which is either a deviation of the design from the specification or a part
of the model that the testbench does not run yet. They are listed in
``dv/tests/known_failures.list``, so ``make test`` reports them without
failing.

============================== ====================================================
Test                           Reason
============================== ====================================================
``seq_regs``                   After a global reset, pair 0 on the loud ramp
                               (seed 5). Expected ``SEQ_STATUS.ENERGY`` set in
                               slot 45 of frame 3, whose slot-44 update brings
                               ``MON_PWR_ED`` to 0x00d7bcac, above
                               ``SEQ_ED_LEVEL``. Seen: ENERGY clear in slot 45 and
                               set in slot 47 of that frame, so the flag lags the
                               monitor.
``seq_erle``                   The testbench gives the echo model e(n) = 0, while
                               the decision unit gives its slicer error. The echo
                               estimates of pair 0 differ from pass 4249, two
                               frames after the 32-symbol guard of DUPLEX_TRAIN
                               ends. The ERLE check itself agrees (pair 0 into
                               DUPLEX_TRAIN, pair 1 to FAIL with cause 2).
``los_ref_move``,              As for ``seq_erle`` in DATA. The echo estimates
``fifo_rate_offset``           differ once the 384-symbol hold after the entry to
                               DATA ends, so ``los_ref_move`` stops at the error
                               limit before the loss of signal.
``tx_training_export``         The segment guard is not built, so the echo
                               canceller updates during the first ``SEQ_GUARD``
                               symbols of a manual ECHO_TRAIN.
``ec_erle_short``,             ``SEQ_GUARD`` is not mapped, and the tests set it to
``ec_erle_medium``,            zero.
``ec_erle_long``,
``ec_silent_p_zero``,
``ec_leak_edges``,
``ec_counters``, ``ec_window``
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

Targets not met
---------------

================================== ========================= ===================================
Target                             Best figure               Reason
================================== ========================= ===================================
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
Line and branch coverage in CI     97.3 % line and 98.2 %     Measured by ``make coverage``, which
                                   branch                     is not yet in CI because not every
                                                              unit runs at the top level. The test
                                                              plan's cover points are not yet
                                                              written.
================================== ========================= ===================================

Tests that fail
---------------

The back-to-back tests are listed in ``dv/tests/known_failures.list``. They
fail on the present design because the receive units are shells, and each
is expected to pass once its units are built. Up to the start of
full-duplex training the design already agrees with the fixed-point model
in every x(n), dg and residual on pairs 0 and 1 of both chips.

========================= ==========================================================
Test                      Stimulus, expected and seen
========================= ==========================================================
Every ``b2b_*`` test      Manual bring-up of both chips. Expected: the FFE, DFE,
                          guard and monitor registers accept their writes, and
                          ``pll_phase_o`` follows the model from FAR_TRAIN on
                          (96 at symbol 180 of slave pair 0 with seed 1). Seen:
                          PSLVERR on ``RX_FFE_CTRL``, ``RX_FFE_REF``,
                          ``RX_DFE_CTRL`` and ``SEQ_GUARD``, and ``pll_phase_o``
                          stays zero.
``b2b_duplex_*``,         DUPLEX_TRAIN. Expected: slicer pulses in every frame and
``b2b_data_*``,           residuals equal to the model's. Seen: no ``tcs_rx_dec``
``b2b_postcursor``        pulse, and the residuals differ from the model from the
                          end of the guard on, because the decision-directed echo
                          update gets e(n) = 0.
``b2b_data_*``,           DATA. Expected: receive beats equal to the model's and
``b2b_rx_backpressure``   to the far end's payload, and overruns only past the
                          FIFO depth. Seen: no receive beat.
``b2b_postcursor``        DFE_EXPORT. Expected: b_1 and ``MON_PWR_E`` near the float
                          model's. Seen: the DFE window and ``MON_PWR_E`` answer
                          with PSLVERR.
========================= ==========================================================

Weaknesses found
----------------

- The testbench accepts counters, ``IRQ_STATUS``, ``IRQ_SUMMARY`` and the
  FIFO start flags up to three cycles late, ``TX_DATA_INDEX`` within one below
  and two above the expected index, and checks the PLL reference outputs on a
  master chip only. The interface specification now gives the exact cycle of
  each, and the testbench does not check them yet.
- In the first frame after a run of transmit DATA symbols ends,
  ``TX_DATA_INDEX`` still shows the length of the run, where the datapath
  specification gives zero. It is zero from the next frame on.
- On a slave chip that has moved the reference away from ``REF_PAIR``, a loss
  of the pair in use moves the reference back to ``REF_PAIR`` whenever that
  pair is usable, even outside DATA and with ``REF_AUTO`` clear. The interface
  specification names only the lowest-numbered pair in DATA as the target.
- The 55 dB ERLE target is met with about 1.7 dB of margin
  (``ec_erle_medium``, pair 2, 56.71 dB, measured by ``make test``). The test
  shaper no longer clips, and every figure stays 1.0 to 2.9 dB below the
  generator's least-squares bound, which includes the noise (Verification,
  section Measured ERLE).
- One echo canceller is about 89,000 cells per pair (``make synth``), well
  above the plan's estimate of 50,000, so the layout must run at reduced
  ``LANES``.
- An echo-window access that is waiting when a pair reset begins is aborted
  by a path that cannot be reached through the single APB port, so it is
  checked only by the unit testbench's reset tests.
- The trellis decoder's unit tests do not see a start metric of 16000 in place
  of 16256. The model's self-test checks the start values.
- The decoder keeps its 49-symbol store in flops, about 62 % of its area.
- The miters of the mutant proofs are shown to fail on a planted fault that
  changes the function. The receiver front end's miter (m021 and m022)
  refutes the echo estimate added in place of subtracted, with a
  counterexample at step 49 that the step control's outputs show, in 502 s
  (``make mutant-proofs``). The echo canceller's miter failed the same check,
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
- The model applies an FFE or DFE window write at once. It is exact for a
  write that completes in slots 36 to 47, after both sums of the frame. The
  specification does not say which sum sees a write in slots 11 to 35.
- The floating-point model leaves out snapshots, so the data-mode MSE figure
  must be measured without them.
- In ``make synth-reduced`` the monitors' power update is the worst path of
  the netlist before repair (-1.92 ns, a 32-bit ripple adder behind the
  update enable), ahead of the echo lane (-1.79 ns). The synthesis estimate
  of the same run meets the clock with 0.34 ns to spare.
- Eight of the thirty mutant rows are not drawn yet. They belong to the
  decision unit and the sequencer, which are not built.
- The top-level testbench does not run the receiver's slicer and decoder
  yet, so ``MON_PWR_E`` and ``MON_PM_GROWTH`` are not checked and the model's
  MSE check sees e(n) = 0. The sequencer's export entry (the export bank
  loaded from the feedback coefficients), the MSE check, the export timeout,
  and the moves to SWITCHOVER and DATA are in the model and its self-test,
  but no top-level test reaches them, because they need a far end. The
  receive half of ``COMMIT_AT_INDEX`` is tested in manual DATA only. The full startup of two
  instances is not written, as the back-to-back testbench is not on the main
  branch yet.
- A read that waits for a snapshot when a pair reset begins cannot be made
  through the single APB port, as with the echo window, so its abort is not
  checked.
- ``seq_erle``, ``los_ref_move`` and ``fifo_rate_offset`` run DUPLEX_TRAIN
  and DATA with the model given e(n) = 0. Once the decision unit gives a slicer error, these states
  need the receiver model's e(n) to keep the echo comparisons exact.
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
