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
Sequencer, snapshots and monitors            Built and checked by the unit's assertions only.
                                             No top-level test drives a pair through the
                                             sequence yet.
                                             ``pll_phase_o`` stays zero, the FFE window answers
                                             with an error, and the echo canceller's filtered
                                             symbols are tied to zero.
Decision unit at the top level               Built with the trellis decoder inside it, but the
                                             equalizer gives it no z(n), so no top-level test
                                             reaches it and its outputs stay idle. Until the
                                             model and the top-level tests cover it, its
                                             arithmetic has been checked only against a
                                             throwaway harness and its bound checkers. The
                                             control unit does not yet open the DFE window, take
                                             ``RX_DATA_INDEX`` for the indexed commit, or load
                                             ``RATE.RX_BITS`` on the rate-load event.
Sequencer, snapshots and monitors            Specified in the startup specification, not built.
                                             With ``MODE.MANUAL`` clear a pair stays in IDLE, so
                                             every state is set through ``MODE.MANUAL``. The
                                             export acknowledge is zero. ``SNAP_REQ`` and
                                             ``SNAP_RELEASE`` are accepted and have no effect.
                                             The sequencer, monitor, timing, FFE, DFE and export
                                             status registers are not mapped.
Receive half of ``COMMIT_AT_INDEX``          Needs the receive DATA counter, so it stays pending
                                             until a ``COMMIT`` or a reset.
Loss of far-end signal                       Needs the receiver. The timing reference therefore
                                             moves only on a pair reset or FAIL.
Layout (``make pnr``)                        Not built. Only synthesis has been run.
============================================ ===================================================

Tests that fail
---------------

These top-level tests fail against the present design and are listed in
``dv/tests/known_failures.list``, so ``make test`` reports them without
failing. Each was read against the specification, which decides that the
design differs.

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
========================= ==========================================================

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
- The sequencer's decisions, guards, monitors and snapshots have been run
  only in a throwaway harness of the control unit, against the startup
  specification. No testbench of the project checks them yet.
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
  only while the noise runs (28 to 51 symbols per pair with seed 1, measured
  by ``make test``). The ties and wraps it counts are the model's, which the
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
- The sequencer's timing where the specification leaves a cycle open
  (``ENABLE``, the first frame after a pair reset, timeouts counted in frames,
  the hand-over from a manual state) is the testbench's reading, listed in the
  verification document, section Rules settled by the testbench.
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
  decision unit and the sequencer. The sequencer is not built.
- A window read of the DFE coefficients completes at once, also while a
  snapshot of them is requested but not yet in force. The wait that the
  startup specification gives for such a read must come from the control
  unit, which knows the request.
