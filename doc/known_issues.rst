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

- The testbench accepts counters, ``IRQ_STATUS``, ``IRQ_SUMMARY`` and the
  FIFO start flags up to three cycles late, ``TX_DATA_INDEX`` within one below
  and two above the expected index, and checks the PLL reference outputs on a
  master chip only, because the specification does not yet give their exact
  cycle.
- The 55 dB ERLE target is met with about 1.7 dB of margin. The test shaper
  overshoots full scale on 2-PAM training, and the saturated DAC samples limit
  the cancellation (test loop specification).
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
  decision unit and the sequencer. The sequencer is not built.
- A window read of the DFE coefficients completes at once, also while a
  snapshot of them is requested but not yet in force. The wait that the
  startup specification gives for such a read must come from the control
  unit, which knows the request.
