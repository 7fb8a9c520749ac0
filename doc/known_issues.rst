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
                                             ``pll_phase_o`` stays zero, the FFE window answers
                                             with an error, and the echo canceller's filtered
                                             symbols are tied to zero.
Decision unit (feedback equalizer, slicers,  Specified, not built. The DFE window answers with an
export receiver, receive payload FIFO)       error, the receive payload port stays idle, and the
                                             slicer error into the step control is tied to zero,
                                             so the decision-directed echo update (full-duplex
                                             states) writes unchanged coefficients.
Trellis decoder in the top level             The decoder is built and passes its unit testbench,
                                             but it is not yet instantiated in the decision unit.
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

These tests fail against the present design, each for a unit or register
that is specified but not built. They are listed in
``dv/tests/known_failures.list``, so ``make test`` reports them without
failing.

============================== ====================================================
Test                           Reason
============================== ====================================================
``seq_regs``                   The sequencer, monitor, receiver and export
                               registers are not mapped.
``seq_silence``                The sequencer is not built, so a pair stays in IDLE
                               with ``SEQ_CTRL.ENABLE`` set.
``seq_slave_onset``            No onset detection, and the registers are not
                               mapped.
``seq_erle``                   No ERLE check, and the monitors are not mapped.
``snap_reads``                 Snapshots are not built, and the FFE and DFE windows
                               answer with an error.
``coef_resets``                The FFE and DFE windows answer with an error outside
                               a reset.
``los_ref_move``               Loss of signal is not built, so the pair stays in
                               DATA and the timing reference does not move.
``rx_commit_index``            The receive DATA counter and the receive half of
                               ``COMMIT_AT_INDEX`` are not built.
``tx_data_index``              ``TX_DATA_INDEX`` keeps the length of the run
                               through the first frame after a DATA run.
``tx_training_export``         The segment guard is not built, so the echo
                               canceller updates during the first ``SEQ_GUARD``
                               symbols of a manual ECHO_TRAIN.
``ec_erle_short``,             ``SEQ_GUARD`` is not mapped, and the tests set it to
``ec_erle_medium``,            zero.
``ec_erle_long``,
``ec_silent_p_zero``,
``ec_leak_edges``,
``ec_counters``,
``ec_window``,
``ec_erle_short_clipping``
============================== ====================================================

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

Weaknesses found
----------------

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
- One echo canceller is about 89,000 cells per pair (``make synth``), well
  above the plan's estimate of 50,000, so the layout must run at reduced
  ``LANES``.
- An echo-window access that is waiting when a pair reset begins is aborted
  by a path that cannot be reached through the single APB port, so it is
  checked only by the unit testbench's reset tests.
- The trellis decoder's unit tests do not see a start metric of 16000 in place
  of 16256. The model's self-test checks the start values.
- The decoder keeps its 49-symbol store in flops, about 62 % of its area.
- The equivalence proof of mutant m021 (receiver front end) has not been
  shown to fail on a planted fault of its own. The same check on the echo
  canceller's miter failed as it should.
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
- ``seq_erle`` and ``los_ref_move`` run DUPLEX_TRAIN and DATA with the model
  given e(n) = 0. Once the decision unit gives a slicer error, these states
  need the receiver model's e(n) to keep the echo comparisons exact.
- The loss, quiet and onset tests use a 2-PAM test source at the ADC, not a
  far-end transmitter through a channel.
- The sequencer's timing where the specification leaves a cycle open
  (``ENABLE``, the first frame after a pair reset, timeouts counted in frames,
  the hand-over from a manual state) is the testbench's reading, listed in the
  verification document, section Rules settled by the testbench.
