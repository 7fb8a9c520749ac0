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
  counterexample at step 49 that the step control's outputs show. That run
  used the proof script by hand and took 502 s. Through ``make
  mutant-proofs`` on a busier machine the same check reached the runner's
  900 s limit and counted as failed. The echo canceller's miter failed the same check,
  run by hand, but its planted fault is not recorded, so that check cannot be
  repeated.
- The proofs of m013 and m017 need about 460 s of processor time each. On a
  machine shared with other jobs, one run of ``make mutants`` stopped both at
  the runner's limit of 900 s of wall-clock time, and both passed when run
  again alone with the same scripts, in 33 minutes.
- Eight of the thirty mutant rows are not drawn yet. They belong to the
  decision unit and the sequencer, which are not built.
