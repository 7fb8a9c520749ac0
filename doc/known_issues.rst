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
96 MHz at the slow corner,         -1.31 ns worst setup      Measured by ``make synth``, with
full design                        slack (synthesis          wire loads estimated for the whole
                                   estimate); -2.24 ns in    die. The one-pair build meets the
                                   the last run              clock with 0.23 ns to spare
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
- One echo canceller is about 112,000 cells per pair (``make synth``), well
  above the plan's estimate of 50,000, so the layout must run at reduced
  ``LANES``. The carry-save rows of the lane products account for about
  24,000 of them.
- The transmitter's acknowledge pulse, export bank load and deframer write
  are asserted in the transmitter checker, but no test reaches them yet,
  because the control unit ties the export load and the acknowledge to zero
  and the decision unit ties the deframer write to zero.
- An echo-window access is taken in the slot that equals its row. This
  compare of the shared slot count enables the access registers and is left
  in place, because the row comes with the request.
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
