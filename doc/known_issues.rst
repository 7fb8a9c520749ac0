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
Segment guards in manual mode                The guards are given only while the sequencer runs.
                                             The startup specification gives them in manual mode
                                             too, but the testbench passes no guard to the model,
                                             so the echo tests that train in manual mode would
                                             fail. The guard follows the specification once the
                                             enable term is taken out of the guard output.
FFE and DFE windows                          Mapped and passed to the receiver and decision unit,
                                             which answer them once they are built. Until then
                                             an access to them waits without end.
Sequencer, snapshots and monitors            Built and checked by the unit's assertions only.
                                             No top-level test drives a pair through the
                                             sequence yet.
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
- In ``make synth-reduced`` the monitors' power update is the worst path of
  the netlist before repair (-1.92 ns, a 32-bit ripple adder behind the
  update enable), ahead of the echo lane (-1.79 ns). The synthesis estimate
  of the same run meets the clock with 0.34 ns to spare.
- The sequencer's decisions, guards, monitors and snapshots have been run
  only in a throwaway harness of the control unit, against the startup
  specification. No testbench of the project checks them yet.
- Eight of the thirty mutant rows are not drawn yet. They belong to the
  decision unit and the sequencer, which are not built.
