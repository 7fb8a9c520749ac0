Verification
============

The top-level testbench (``mz_tb``) drives ``mz_top`` through its ports only
and compares everything it can observe with a reference built from the
interface and datapath specifications. The datapath arithmetic comes from the
fixed-point C model (``dv/model/mz_model.c``), which the testbench calls over
DPI once per pair and symbol. Everything around the arithmetic (frame timing,
commits, bank swaps, resets, the converter FIFOs, the payload handshake, the
register file and the interrupt) is modelled in the testbench itself from the
rules of the specification. No expected value is taken from the design.

Testbench
---------

The testbench is a plain class-based SystemVerilog testbench. The clock runs at
96 MHz. Every input is driven at the falling edge of ``clk_i`` and every output
is sampled at the rising edge, so the reference sees each cycle exactly as the
design does. One environment object (``mz_tb_env``) holds the stimulus, the
reference and the checks, and it is stepped once per cycle.

Stimulus comes from four drivers:

- an APB4 master with blocking read and write tasks that return PSLVERR, with
  random idle cycles and random address and data on the idle bus
- per-pair converter strobes on a 12-cycle (DAC) and 24-cycle (ADC) grid at a
  random offset to the frame, each strobe moved by a random -1, 0 or +1 cycle;
  a test can add strobes, hold strobes back or switch the jitter off
- a transmit payload source that waits a random number of cycles into each
  ready window, puts random data in the low ``tx_payload_bits_o`` bits and
  random bits above them, and sometimes raises valid before the window opens
- a receive payload sink with random backpressure

The reference follows the frame timer from the reset rule (slot 0 while
``rst_ni`` is low, one slot per rising edge after it). At every frame boundary
it decides, for each pair, the state, rate, shaper bank, precoder bank and role
in force, and calls the model for the symbol that starts. The model's four
samples are written into a DAC FIFO reference in slots 28 to 31, and the DAC
strobes read them under the start, underflow and discard rules. The expected
value of ``dac_data_o`` is therefore known in every cycle, and it is compared in
every cycle, not only after strobes. The same reference gives the ready window,
``tx_payload_bits_o``, the underruns, the ADC FIFO events and the counters.

A second, independent check recomputes every DATA symbol from the
specification's scrambler, trellis encoder, mapper and precoder formulas, using
the x(n) history returned by the model, and compares a(n) and x(n) with the
model. The modulo boundary test uses the same code to choose beats.

Every APB access that completes is checked against a register reference:
PSLVERR for every access, the read data for every register and coefficient
window that is built, and the effect of every write. The counters,
``IRQ_STATUS``, ``IRQ_SUMMARY``, the ``STATUS`` flags and ``TX_DATA_INDEX``
must hold their new value from exactly the cycle that the interface
specification gives, and ``irq_o``, ``pll_ref_pair_o`` and ``pll_ref_hold_o``
are compared in every cycle of every test, on a master and on a slave chip.
Tests add explicit checks on top of this for the cases they are about.

The testbench ends each test with ``TEST PASSED: <name>`` or
``TEST FAILED: <name> (<n> errors)``. Each mismatch is reported with
``$error``. A failed test ends with ``$fatal``, so the simulator exits with a
non-zero status. A watchdog fails a test that runs past its cycle budget. A
run that takes more than ``TEST_TIMEOUT`` seconds of wall-clock time (3,600 s
by default) fails as a time-out. A
progress line is printed every 2,000 frames and at each step of a test, and the
numbers of compared DAC samples, symbols, beats and checked accesses are
printed at the end.

Rules settled by the testbench
------------------------------

Where the specification leaves a cycle or a reading open, the testbench
accepts the outcomes listed here and checks everything else exactly.

============================================ ===============================================
Item                                         What the testbench accepts
============================================ ===============================================
``CNT_TX_UNDERRUN`` after ``CLEAR_COUNTERS`` Not checked until the next clear or pair reset,
in slot 31 or 32 of a frame with an          because the reference does not order such a
underrun                                     clear against the count at the edge that ends
                                             slot 32
``SIGNAL_LOST``, ``CNT_SIGNAL_LOST``         The loss is taken as declared in slot 47 with
                                             the move to SILENCE, so both read the new value
                                             from slot 0 of the first frame in SILENCE
``TX_DATA_INDEX`` after a ``RESET`` written  Not checked in slot 0 of the next frame, where
in slot 47                                   the frame rule gives zero and the reset rule
                                             the old value
``STATUS.TX_DATA``                           Checked once the state has been steady for two
                                             frames
``STATUS.TX_BITS``, ``STATUS.RX_BITS``       Not checked from a pair reset to the next
                                             ``COMMIT``, nor for three frames after an indexed
                                             commit
``pll_phase_o``                              Checked to be zero in reset and in IDLE, and in
                                             every cycle where the decision scoreboard runs
DFE and FFE windows                          Checked from a reset until the loop of the
                                             window first runs (the feedback equalizer in
                                             FAR_TRAIN or DUPLEX_TRAIN, the equalizer once
                                             ``SEQ_STATUS.FFE_ON`` is set), then by the
                                             decision scoreboard for reads that complete in
                                             slots 11 to 47, and in slots 0 to 10 while a
                                             snapshot holds the set. Other reads in slots 0
                                             to 10 are not checked.
A commit that clears ``MODE.MANUAL``         The sequencer takes over the state in force at
                                             the next boundary, with its quiet and loss
                                             counts at zero
``SEQ_STATUS.FFE_ON``, ``RX_DATA``           The value of the read's frame or of the frame
                                             before
Sequencer, monitor and decision-side         In the frame of a ``PAIR_CMD.RESET`` write,
registers                                    sequencer and monitor reads before the write
                                             are checked, except those in slots 45 to 47.
                                             Decision-side reads and reads after the write
                                             are not checked.
``EXPORT_STATUS``, ``CNT_EXPORT_*``          A read in slots 39 to 47 of frame n returns the
                                             value after symbol n or after symbol n - 1, an
                                             earlier read that after symbol n - 1.
                                             ``ACK_SENT`` counts from the end of the frame of
                                             the transmitter's pulse. ``FAR_BITS`` is checked
                                             once ``HOLD_FAR`` is set, as it has no reset
                                             value.
``RX_DATA_INDEX``                            Checked in frames whose data mode equals that of
                                             the frame before. In manual DATA the receive
                                             side is in data mode from the first DATA frame.
Read of a held set before the hold           Completes in slot 0 of the next frame (FFE and
                                             DFE windows), or two slots after the row read of
                                             the next frame's pass (echo window)
============================================ ===============================================

The reference also makes these choices. The acknowledge bit of an export
frame's header is ``HOLD_FAR`` after the decision call of the frame in which
the first sync symbol is formed. A DAC strobe in the cycle of a shaper
write reads before the write. The ADC FIFO start decision includes a strobe in
slot 47, and the ADC checks of a pair are dropped if that strobe decides the
start. An indexed commit takes ``RATE.TX_BITS`` as it is when
``COMMIT_AT_INDEX`` is written, and applies it to the DATA symbol whose index
equals ``COMMIT_INDEX``. ``STATE_CHANGE`` is set at every boundary where a
commit changes the state. Tests avoid the few stimuli whose outcome the
specification leaves open (a write to the export bank in the frame where export
starts), and the reference reports such a stimulus as a testbench
error. On a slave chip, tests also avoid a change of ``REF_PAIR``, which the
reference does not model.

At the sequencer's move into DFE_EXPORT the reference loads the export bank
with the model's rounded feedback taps after the decision call of the frame
that ends, which are the values the export bus shows in slot 46 of that
frame. The deframer's writes into the precoder staging bank reach the
reference after the decision call of their frame, and the sequencer's move
into SWITCHOVER loads the reference's active bank from it. A staging-bank
read in slots 42 to 47 of a frame in DFE_EXPORT or SWITCHOVER is not
checked, because the deframer writes in slot 41. The reference does not
follow the rate that the first good export frame loads into
``RATE.RX_BITS``, so a test that sends export frames gives them the receive
rate in force.

The timing reference keeps, for every pair, the boundary at which it last
became usable, and decides each move and return from the candidates of the
boundary as the interface specification gives them. A pair whose reset
completes in slot 47, or that enters FAIL or leaves its usable states at the
boundary, is therefore never taken, and a new pair lost before the release
leads to a second move.

Receive side
------------

The receive side is checked at observation points inside each pair as well as
at the ports. These wires of ``mz_pair`` are fixed by the design as
observation points, and the testbench reads them through the hierarchy
``mz_tb.dut.u_top.gen_pair[p].u_pair`` (types in ``rtl/mz_pkg.sv``):

===================== ==================== ==============================================
Signal                Type                 Compared with the model
===================== ==================== ==============================================
``tx_shp_sym``        ``tx_sym_t``         x(n) and the ``on`` flag, in slot 40 of frame n
``ec_rx_echo``        ``ec_echo_t``        every echo_0(n) and echo_1(n + 1)
``rx_nlms_residual``  ``rx_residual_t``    every residual_p(n) with its dg_p(n)
``nlms_ec_step``      ``nlms_ec_step_t``   every delta load, with the update and decision
                                           flags on the phase-0 load
``ec_ctl_count``      ``ec_count_t``       products, updates and saturations of every pass
``nlms_ctl_status``   ``nlms_status_t``    in slot 40 of frame n, P(n) and g(n), and the
                                           gear, flags and F of pass n - 1
===================== ==================== ==============================================

Each pulse stream is compared in order with the values of the model, so the
testbench needs no slot of its own for a pulse, only one pulse per pass. More
than three pulses ahead of the model, or three model values never seen, is an
error. Pulses while the pair is in reset are ignored. In the first frame
after a reset, the phase-1 echo and the count pulse up to slot 12 belong to
the clearing pass and must be zero. The deltas are compared where the model
defines them, that is for passes whose previous frame was ECHO_TRAIN, and the
flags always.

The testbench calls ``mz_model_rx_symbol`` for each running pair in slot 47 of
every frame, after the transmit call of the symbol and before that of the
next one. It passes the segment guard of the symbol and the echo snapshot in
force in the frame. At the boundary that follows, ``mz_model_seq_symbol``
takes dg_0(n) and residual_0(n) of that call, updates the monitors and gives
the state of the next frame, which the reference then uses for the
transmitter, the echo canceller and every register. The sequencer follows
``SEQ_COUNT`` in manual states too, so the guards hold the loops there as
well. The loop tests set ``SEQ_GUARD`` to zero because they plan their
updates from the 384-symbol hold alone. Its samples are the ones the testbench's own ADC FIFO reference
drains in slots 8 and 20. Slot 47 comes after every echo window access that
the frame's pass serves has started its access phase, so the testbench hands
each such access to the model first (``mz_model_ec_read`` before
``mz_model_ec_write``). An echo window access must complete exactly two slots
after the read of its row, and a read must return the model's value.

``NLMS_P``, ``NLMS_G``, ``EC_PROD_LAST``, ``EC_UPD_LAST``, ``EC_PROD_TOTAL``,
``EC_UPD_TOTAL``, ``EC_STATUS``, ``CNT_EC_ACC_SAT`` and ``CNT_EC_COEF_SAT``
are checked exactly as well. A read in
slot s of frame n must return P(n) from slot 3 on, g(n) from slot 21 on, and
the values of pass n - 1 from slot 5 on, else those of the frame or pass
before. The staged step and receiver settings (``NLMS_*``, ``RX_DC``) reach
the model at the commit, ``RX_GAIN`` and ``EC_CTRL`` at the boundary after
their write. After ``CLEAR_COUNTERS`` the totals are no longer checked.

Echo channel
~~~~~~~~~~~~

A test can connect each pair's DAC port to its ADC port through an echo path
from ``dv/tests/cases/`` (test loop specification). The channel takes the
sample that ``dac_data_o`` shows after each DAC strobe once the DAC FIFO has
started, so DAC sample i is phase i mod 4 of its symbol. ADC sample k, the
k-th sample written into the ADC FIFO since the pair left reset, is output
2k + c of the convolution of these samples with the table at the DAC rate.
The offset c is fixed once, at the first ADC strobe after the DAC has sent
two samples, as the largest multiple of four that leaves at least one sample
of margin. So d_0 always falls on DAC phase 2 and d_1 on phase 0, and a
strobe that needs a sample not yet sent is an error. The sum is shifted
right by 17, noise from ``$dist_normal`` (standard deviation 32, seeded per
pair from the test seed) is added, and the result is rounded and saturated
to 16 bits as the test loop specification describes. The sampling phase
word is ignored, because the timing loop is not built yet. Until the channel
is loaded a pair's ADC sees the default ramp. The echo tests load it before
the global reset, because the ramp would leave an offset in the DC estimate
that decays over about 32,768 symbols.

A channel can also be quiet, with no echo path, so that its ADC sees only the
noise and a far-end test source. The source adds a random 2-PAM level, held
for both samples of a symbol, to every ADC sample. It stands in for the far
end in the single-instance tests of onset and loss of signal. A test can
also queue the signs of the source's symbols, which is how
``seq_export_timeout`` sends a slave far end's scrambled export frames.

ERLE meter
~~~~~~~~~~

Each pair's meter sums dg_0 squared and residual_0 squared over windows of
1,000 phase-0 residuals, from the observed pulses and from the model
separately, and reports 10 log10 of their ratio. The two sums must be equal
in every window. A test result uses the ratio of the sums over the last five
windows.

Decision side
~~~~~~~~~~~~~

The decision scoreboard (``mz_tb_rxd_ref``) runs on every pair in every
test. It enables the model's decision call (``mz_model_rxd_symbol``), which
the testbench makes in slot 47 right after the receive call of the same
frame. From then on the model forms e(n) with its own slicer and hands it,
with the filtered symbols, to the echo canceller's model, so the decision
deltas of pass n + 1 use e(n). The model applies the equalizer and feedback
updates with e(n - 1) at the start of the call for n, so its taps after that
call are the ones that form z(n) and y(n). The feedback update takes the
``RX_DFE_CTRL.MU_SHIFT`` that the model kept with e(n - 1) in the call for
n - 1, the mu_b in force in frame n - 1, so a commit at the boundary before
frame n first changes the update of frame n + 1.

The scoreboard reads these further wires of ``mz_pair`` and the ports:

========================== ================ ===============================================
Signal                     Type             Compared with the model
========================== ================ ===============================================
``rx_tcs_z``               ``rx_z_t``       every z(n), in order
``tcs_rx_dec``             ``tcs_dec_t``    every y(n), a(n) and e(n), in order
``tcs_nlms_err``           ``tcs_err_t``    every e(n), in order
``rx_ec_xf``               ``rx_xf_t``      every xf_0(n) and xf_1(n), in order
``tcs_tx_pre_wr``          ``pre_wr_t``     every staging write with its tap, in order
``tcs_tx_dfe_export``      64 x 16 bits     sat16((b_k + 2^7) >> 8) of every tap in slot 46
``tcs_status_o``           ``tcs_status_t`` ``rx_data`` and ``rx_data_index`` in slot 40,
                                            the export flags, deframer and far rate in
                                            slot 47
``tcs_event_o``            ``tcs_event_t``  every growth and every export event, in order
``pll_phase_o``            port             bits 31:16 of Theta(n) from slot 45 of frame n
                                            to slot 44 of frame n + 1, zero in reset
``rx_payload_*``           ports            every beat leaving with its bit count, in
                                            order, and valid in every cycle
========================== ================ ===============================================

Every pulse of symbol n comes in frame n before the decision call, so the
scoreboard settles each pulse stream at that call. The pulses seen in the
frame are paired in order with the values the model gives for symbol n, and
a pulse left over on either side fails the test at once, in every test. The
slot is checked where the receiver specification names it: 40 for y(n),
a(n) and e(n), 41 for staging writes and export events and 45 for the
growth. Only the payload beats, which leave at the sink's pace, are compared
in order across frames.

The receive FIFO is followed with the model's beats. A beat enters at the
edge that ends slot 45, and it is dropped as an overrun if the FIFO is full
in that cycle, unless a beat leaves in the same cycle. Each overrun raises
``CNT_RX_OVERRUN`` and ``IRQ_STATUS.RX_OVERRUN`` in the register reference.
FFE and DFE window reads of a frame are compared with the model's taps after
the decision call of that frame. A read in slots 0 to 10 of a set held by a
snapshot is compared at once with the taps of the call before. A window
write reaches the model before the decision call of its frame if it
completes before the slot in which the sum reads its tap, and again after
the call, in slot order with the reads and the export bus, if it completes
in or after the slot of the tap's update.

The sequencer model takes the decision model's results of symbol n at the
boundary that ends frame n: e(n), the data mode of the symbol, the
flags ``HOLD_FAR``, ``FAR_ACK`` and ``FAR_MARKER``, and the growth of symbol
n - 1, which the growth monitor uses in frame n. ``ACK_SENT`` comes from the
transmitter model, set at the end of the frame that sent the last symbol of
an export frame whose acknowledge was set, and cleared at every entry into
DFE_EXPORT. The reference checks ``MON_PWR_E``, ``MON_PM_GROWTH``,
``EXPORT_STATUS``, ``CNT_EXPORT_GOOD``, ``CNT_EXPORT_BAD``, ``RX_PHASE``
and ``RX_TIMING_INT`` against these records. ``RX_PHASE`` and
``RX_TIMING_INT`` return Theta(n) and I(n) from slot 44 of frame n exactly.

Test plan
---------

============================ ========================================================== ========================================
Test                         What it checks                                             Rule covered
============================ ========================================================== ========================================
``tx_pam_all``               All four pairs in manual DATA at different rates, then     DATA symbols, precoder, shaper, ``RATE``
                             each stepping through 3, 4, 5 and 6 bits with ``COMMIT``.  and ``COMMIT`` at the frame boundary,
                             Random precoder taps through the staging bank and          ``PRE_LOAD``, ready window and
                             ``PRE_LOAD``, random shaper taps in both banks. Every DAC  ``tx_payload_bits_o``
                             sample compared for at least 2,500 DATA symbols per rate
                             and pair.
``tx_modulo_boundary``       Beats chosen so that the rounded precoder value is exactly Precoder modulo reduction: +1.0 becomes
                             +1.0, -1.0, +3.0 and -3.0 at 6, 4 and 3 bits, with shaper  -1.0, -1.0 stays -1.0
                             phase 0 set to pass x(n) through. Fails unless every pair
                             hits +1.0 and -1.0 at each rate and +3.0 and -3.0 at least
                             once, and each hit gives the sample -32768.
``tx_bank_swap``             ``SHP_SWAP`` completing in slot 47 and in slot 0, two      Shaper bank swap, requests that meet on
                             swaps in one frame, writes to the bank in use (with and    the shaper banks
                             without a swap pending) refused, writes to the other bank
                             before the swap used by it, ``STATUS.SHP_BANK``.
``tx_underrun``              Beats withheld at chosen symbols, two in a row, and one    Transmit underrun, ``CNT_TX_UNDERRUN``,
                             offered after its window. Zero bits sent, the counter,     ``IRQ_STATUS``, ``IRQ_SUMMARY``,
                             ``IRQ_STATUS.TX_UNDERRUN``, ``irq_o``, W1C and             ``irq_o``, W1C, ``CLEAR_COUNTERS``,
                             ``CLEAR_COUNTERS``. The flag read in slots 32 and 33 and   cycle of the flag and the count
                             the count in slots 32 and 35 of underrun frames.
``tx_long_jitter``           40,000 DATA symbols on every pair with jittered strobes    DAC FIFO, converter strobe jitter
                             and random payload gaps. Every DAC sample counted and
                             compared, ``CNT_DAC_UNDER`` read as zero every 5,000
                             symbols.
``tx_training_export``       ECHO_TRAIN, DFE_EXPORT, SWITCHOVER and DATA with random    Training and export symbols, export
                             export banks, as master and as slave. The role change and  frame, marker, SWITCHOVER, role
                             the first ECHO_TRAIN commit meet at one boundary. One pair polynomials, export bank error
                             enters SWITCHOVER from ECHO_TRAIN. Export frames whole,
                             128 marker symbols, export bank write refused during
                             export.
``reset_mid_traffic``        Global reset in mid-traffic with an ID read set up in the  Global reset, pair reset, accesses in
                             first cycle after the release, coefficient accesses        the first cycle after each reset
                             refused through frame 0 and accepted in slot 0 of frame 1.
                             Pair resets in mid-traffic (one requested in slot 47) with
                             the other pairs checked throughout, ``STATUS.IN_RESET``,
                             coefficient accesses refused up to the last cycle of the
                             reset and accepted in the first cycle after it, counters
                             cleared. ``TX_DATA_INDEX`` and ``STATUS`` read two cycles
                             after a pair reset write, ``IN_RESET`` in slots 45 and 0
                             at the end of the reset, ``DAC_STARTED`` in slots 29 and
                             32 of the first frame out of it, and ``ADC_STARTED`` in
                             slots 45 and 0 around the next five boundaries.
``apb_regs``                 Reset values of every register (``STATUS`` in frame 0),    Register map, access types, PSLVERR
                             read-write fields, read-only writes, partial strobes,      rules, commits
                             unaligned and unmapped addresses (read data zero), out-of-
                             range ``STATE`` and ``TX_BITS``/``RX_BITS``, coefficient
                             windows with random upper bits, staged readback,
                             ``COMMIT`` with a later write in the same frame,
                             ``COMMIT_AT_INDEX`` under DATA, and ``COMMIT`` cancelling
                             a pending indexed commit. ``STATE_CHANGE`` read in slot 45
                             and slot 0 around a commit, ``TX_DATA_INDEX`` read in
                             every slot.
``tx_data_index``            One pair into manual DATA, to IDLE and back to DATA.       ``TX_DATA_INDEX``
                             ``TX_DATA_INDEX`` read in the frames before, at the start
                             and at the end of each run.
``dac_underflow_align``      A DAC strobe that comes early and finds the FIFO empty (an DAC FIFO start and underflow rules
                             extra strobe with the next regular one missing): zero for
                             that strobe, the next sample discarded, every later sample
                             at its count, ``CNT_DAC_UNDER`` = 1, the flag and
                             ``irq_o``. An extra strobe with a sample left gives no
                             underflow. Strobes exactly in slots 31 and 32 of the start
                             frame. The other pairs stay clean.
``adc_fifo_errors``          ADC strobes withheld and doubled on one pair until the     ADC FIFO underflow, overflow, zero fill
                             FIFO runs empty and full, then brought back to its start   and discard rules, strobes during a pair
                             level. Counters and flags against the reference,           reset
                             ``irq_o``, W1C. Doubled strobes during a pair reset raise
                             nothing.
``dac_fifo_full``            Five DAC strobes held back on one pair, twice, so that the DAC FIFO full rule, ``DAC_UNDER`` on a
                             FIFO holds eight samples and the last shaper write of the  full write, cycle of the flag and the
                             frame after finds it full. That sample is lost, and the 15 count
                             samples after the fill must follow the model's samples in
                             order without it. ``DAC_UNDER`` read in slot 31 (clear)
                             and slot 32 (set) of the full write, ``CNT_DAC_UNDER``
                             before and after it, and ``irq_o``. Extra strobes bring
                             the FIFO back to its level.
``conv_flag_edges``          One pair without strobe jitter: an extra DAC strobe that   Cycle of ``ADC_OVER``, ``ADC_UNDER`` and
                             finds the FIFO empty, ADC strobes held back until a drain  ``DAC_UNDER``
                             finds it empty, and extra ADC strobes until one finds it
                             full. Each flag is cleared before its event and read once
                             in the cycle of the event (clear) and once in the cycle
                             after it (set). Counters against the reference, the other
                             pairs clean.
``ec_erle_short``            All four pairs in manual ECHO_TRAIN on the short loop's    Echo canceller, NLMS step control and
                             echo path with noise, 30,000 training symbols. Every       gears, front end, bit-exact at every
                             observation point and register compared with the model.    symbol. ERLE target
                             Fails unless each pair's ERLE over the last 5,000 symbols
                             is at least 55 dB and no DAC sample reaches full scale.
``ec_erle_medium``           As ``ec_erle_short`` on the medium loop                    As ``ec_erle_short``
``ec_erle_long``             As ``ec_erle_short`` on the long loop, ``RX_GAIN`` 2.0     As ``ec_erle_short``
``ec_erle_short_clipping``   As ``ec_erle_short`` with the shaper at unit DC gain,      Shaper saturation, ERLE through a
                             which clips on training symbols. Fails unless some DAC     clipping DAC
                             samples of each pair reach full scale.
``ec_silent_p_zero``         1,200 training symbols, then 5,000 silent ones. ``NLMS_P`` P reaches zero, D = eps, g saturation,
                             reads 0, ``NLMS_G`` reads mu 2^31 / eps within the         no update while silent
                             reciprocal's accuracy (``NLMS_EPS`` 65535, pairs 0 and 1)
                             or saturated (``NLMS_EPS`` 16, pairs 2 and 3),
                             ``EC_UPD_LAST`` and ``EC_STATUS`` 0, no saturation.
``ec_leak_edges``            Silence until P is zero, training, silence, training and   Update conditions, F(n), leak shift
                             silence at ``NLMS_LEAK`` 8, a leak shift of 9 refused.     range, saturation counters
                             Every pass's update count from the count pulse against the
                             update conditions (zero through each 384-pass hold),
                             ``EC_UPD_LAST`` read throughout each hold, both saturation
                             counters zero.
``ec_counters``              2,400 ECHO_TRAIN symbols on all pairs. Every pass counts   Work counters and totals
                             768 products and 768 or 0 updates by the update
                             conditions, ``EC_PROD_LAST`` reads 768 and ``EC_UPD_LAST``
                             768 after the hold, and both totals equal the sums of the
                             counts seen per pass.
``ec_window``                Echo window reads served by the row read in the first      Echo window timing and values, write
                             access slot, one slot earlier and at random, then a write, replacing the write-back, access to a
                             for a first access cycle in every slot, on an updating     pair in reset
                             pair. An access right after a pair reset request completes
                             at once with PSLVERR, and reads after the reset return
                             zero.
``ec_saturation_irq``        Every echo coefficient of pairs 0 and 1 written at either  Estimate, lane and coefficient
                             rail in IDLE, then about 700 ECHO_TRAIN symbols on the     saturation, ``SATURATION`` and the
                             short loop's echo path, compared with the model at every   saturation counters at their load edge
                             symbol. ``IRQ_STATUS.SATURATION`` read in slot 4 (clear)
                             and slot 5 (set) of the frame after a saturating pass, and
                             ``CNT_EC_ACC_SAT`` and ``CNT_EC_COEF_SAT`` in the same two
                             slots. Fails unless the model counts both kinds on pairs 0
                             and 1 and none on pairs 2 and 3.
``rx_decision_echo``         All four pairs on the short loop's echo path in manual     Equalizer, timing loop, training and
                             ECHO_TRAIN for 6,000 symbols, DUPLEX_TRAIN for 3,000 and   data-mode slicers, trellis decoder,
                             DATA for 3,000 at 3 to 6 bits. With no far end, the        receive FIFO, phase word, FFE and DFE
                             decisions follow the residual noise. Every observation     windows, bit-exact at every symbol
                             point of the decision scoreboard compared, random FFE and
                             DFE window reads every 97 frames. Fails unless every
                             decision, growth and beat has been compared.
``rx_payload_backpressure``  All four pairs in manual DATA at 3 to 6 bits on the short  Receive FIFO depth, overrun rule,
                             loop's echo path. The sinks are held from an empty FIFO    ``CNT_RX_OVERRUN``,
                             for 16 frames, which must leave exactly 16 beats and no    ``IRQ_STATUS.RX_OVERRUN`` and ``irq_o``
                             overrun, then for 40 frames, which must drop at least 23.
                             In the second hold ``CNT_RX_OVERRUN`` is read in slots 44
                             to 47 of every frame, each time with ``IRQ_STATUS`` or
                             ``IRQ_SUMMARY`` two slots apart. Counter, flag and
                             ``irq_o`` read against the reference, and every beat
                             compared before and after.
``rx_overrun_timing``        Each pair in turn in manual DATA at 3 bits with            Cycle of the receive overrun, its flag,
                             ``RX_OVERRUN`` enabled and its sink held, so that every    count, ``IRQ_SUMMARY`` and ``irq_o``
                             beat from the 65th DATA frame on is dropped. For 11
                             frames, most with the flag cleared in slot 38,
                             ``IRQ_STATUS.RX_OVERRUN``, ``CNT_RX_OVERRUN`` and
                             ``IRQ_SUMMARY`` are read in slots 44 to 47, where each
                             drop must show from slot 46, and ``irq_o`` is sampled in
                             slots 46 and 47, where it must show from slot 47. A pop in
                             slot 45 saves the frame's beat and a pop in slot 46 does
                             not.
``rx_payload_reset``         One pair at a time in manual DATA at 3 bits, with its      Payload ports in a pair reset, receive
                             transmit beats withheld and its sink held for 60 frames.   FIFO emptied by a pair reset
                             ``PAIR_CMD.RESET`` completes in slot 44, 45, 46, 47, 0, 1,
                             30 or 31, each pair twice, with the sink ready from that
                             cycle on. One beat must leave in the write cycle.
                             ``rx_payload_valid_o`` and ``tx_payload_ready_o`` must be
                             low from the next cycle until three frames after the
                             reset, and no further beat may leave.
``rx_path_metrics``          All four pairs in manual DATA at 3 to 6 bits, first for    Modular path metrics through wraparound,
                             300 symbols with ``RX_GAIN`` zero and the echo canceller   tied add-compare-selects and tied best
                             frozen, so that y(n) is zero, midway between the subsets,  states at the top level
                             then for 3,000 symbols with noise of 6,000 LSB standard
                             deviation added at the ADC. Every growth and beat against
                             the model. Fails unless, on each pair, the model counts at
                             least 100 tied add-compare-selects and 10 symbols with a
                             tied best state, and the best metric wraps at least 10
                             times.
``rx_snapshot_loops``        All four pairs through ECHO_TRAIN, FAR_TRAIN with the      Snapshot of running FFE and DFE sets,
                             equalizer started after 64 symbols, and DUPLEX_TRAIN. On   reads that wait for the hold
                             pair 0 a snapshot of both sets requested in every slot,
                             with an FFE and a DFE read issued right after the request,
                             reads in a random slot of the held frame and reads after
                             the release, each against the model's taps.
``rx_dfe_mu_commit``         All four pairs through ECHO_TRAIN into FAR_TRAIN, with the Feedback update of frame n + 1 with the
                             equalizer started after 64 symbols, then 12 commits of     mu_b of frame n across ``RX_DFE_CTRL``
                             ``RX_DFE_CTRL.MU_SHIFT`` at frame boundaries while the     commits
                             feedback equalizer adapts: jumps between 6 and 20 (the
                             other way round on the odd pairs) and random values, three
                             times at two consecutive boundaries, once with the move to
                             DUPLEX_TRAIN. After each commit every feedback tap of
                             every pair is read through the DFE window from slot 11 of
                             the next frame on (one tap per pair between two
                             consecutive commits), against the model's taps. Fails
                             unless every read is compared and at least half of the
                             pair commits change the step of the frame after them.
``rx_ffe_rounding``          All four pairs in manual DATA with ``RX_GAIN`` 4, the echo Rounding of z(n) at the half
                             canceller frozen at zero and ``RX_FFE_REF`` 0x2FFFFF, so
                             that the equalizer sum lies one LSB below the rounding
                             half of z(n) whenever the reference tap's input is 1, and
                             z(n) is 1 for that input alone. Every z(n) against the
                             model for 1,000 symbols. Fails unless each pair has at
                             least 20 symbols with z(n) of 1.
``rx_export_search``         All four pairs in manual DFE_EXPORT on their own echo for  Export frame receiver in SEARCH,
                             1,200 symbols, so the deframer searches without a far      export events and counters
                             end. ``CNT_EXPORT_GOOD``, ``CNT_EXPORT_BAD`` and
                             ``EXPORT_STATUS`` read every 40 frames against the model.
                             Fails on any export event that the model did not give.
``pll_ref_failover``         Change to a slave chip with every pair in IDLE, where hold Reference selection on a slave chip,
                             rises in slot 1, then every pair in manual DATA. The       ``REF_AUTO``, ``CHIP_STATUS``, pair
                             ``REF_PAIR`` pair is reset in a random slot and in slot 47 reset and FAIL of the reference pair,
                             and returns at the end of its first FAR_TRAIN frame, is    returns
                             sent to FAIL while another pair has gone from DATA to
                             FAR_TRAIN, is reset with ``REF_AUTO`` clear, and is reset
                             with no other pair usable until one or two pairs become
                             usable at one boundary. The pair taken is the one usable
                             longest, the lowest on a tie. Both outputs compared in
                             every cycle, ``CHIP_STATUS`` read in each interval, every
                             change of the outputs listed, and the other pairs' DAC
                             samples counted. Then every pair to IDLE, back to master
                             (hold falls in slot 1) and a new ``REF_PAIR`` on the
                             master.
``ref_move_order``           Slave chip with ``REF_AUTO``, the ``REF_PAIR`` pair in     Reference move by the age of the timing
                             DATA, one other pair usable first and two more at one      loops, the slot-47 reset, a new pair
                             later boundary. The ``REF_PAIR`` pair is reset, and in the lost before the release
                             same frame the oldest other pair is reset in slot 47, so
                             the lower of the two younger ones is taken. Then the new
                             pair is reset in the frame between the move and the
                             release, which gives a second move, and the new pair is
                             committed to IDLE at the release boundary, which gives a
                             second move one frame later. Each edge of both outputs at
                             its cycle, ``CHIP_STATUS`` in every interval, and the
                             return of ``REF_PAIR`` at the end of its first FAR_TRAIN
                             frame.
``ref_slave_start``          Master chip with ``REF_AUTO`` clear and every pair in      First reference of a new slave, a
                             IDLE, changed to a slave by a ``CHIP_CTRL`` write of       slot-47 ``CHIP_CTRL`` write, hold with
                             ``ROLE`` and a new ``REF_PAIR`` that completes in slot 47, ``REF_AUTO`` clear
                             by a ``ROLE`` write earlier in the frame and a
                             ``REF_PAIR`` write alone in slot 47, and by a write in
                             slot 46, in the seed's order. The earlier ``REF_PAIR`` is
                             made usable first and the new one some frames later. Every
                             edge of both outputs at its cycle, ``CHIP_STATUS`` around
                             the boundary and at the first usable frame, and no move or
                             return. Then every pair reset and the chip back to master.
``seq_regs``                 Reset values, values in and out of range, partial strobes, Registers of the adaptive units, ranges,
                             read-only writes and the staged and active copies of every staging, reset values, pair reset
                             sequencer, receiver and monitor register. The FFE
                             reference tap reads ``RX_FFE_REF`` and refuses a write.
                             Through a pair reset the settings keep and the rest
                             clears. Monitors read in random slots on the loud ramp
                             with random shifts. After a global reset, ``SEQ_STATUS``
                             read in slot 45 of eight frames, each read followed by
                             one of ``MON_PWR_ED``.
``seq_silence``              ``ENABLE`` on three pairs of a master chip, the quiet      IDLE to SILENCE, quiet count, master's
                             count on two quiet pairs and their move to ECHO_TRAIN with move to ECHO_TRAIN, silence timeout,
                             the guard, 2 x ``SEQ_QUIET`` frames after SILENCE. The     FAIL and its cause, ``IRQ_STATUS.FAIL``,
                             pair on the loud ramp fails by the silence timeout         retry after an unanswered segment 3
                             (cause 1, ``IRQ_STATUS.FAIL``, ``irq_o``), stays in FAIL
                             for 100 frames, and starts again from IDLE after a pair
                             reset. A pair without ``ENABLE`` stays in IDLE. Pair 0
                             gets no answer in segment 3, returns to SILENCE without
                             ``IRQ_STATUS.FAIL`` and starts ECHO_TRAIN again.
                             State, ``SEQ_STATUS``, ``SEQ_COUNT`` and three monitors
                             read in every frame.
``seq_slave_onset``          Slave chip on quiet channels, waiting for onset 200 frames Slave onset by energy detect,
                             past ``SEQ_SILENCE_TIMEOUT`` with ``ONSET_WAIT``, then a   ``ONSET_WAIT``, ``ENERGY``, guard, slave
                             far-end 2-PAM source on one pair, FAR_TRAIN, the final     segments 2 to 4, ``FFE_ON``, the
                             ECHO_TRAIN and the second FAR_TRAIN. The other pair hears  slave's guard
                             a far end from its entry to SILENCE, stays in SILENCE, and
                             sets ``ONSET_WAIT`` no sooner than ``SEQ_QUIET`` frames
                             after its last frame with ``ENERGY``.
``seq_silence_stop``         A master pair stopped in its first SILENCE frame by        Quiet and loss counts and arming while
                             clearing ``ENABLE``, and another by a commit of manual     the sequencer is stopped, master's move
                             SILENCE, quiet for 30 frames, then a burst of energy of 10 on the count of the boundary,
                             to 30 frames, and run again while the burst is still seen. ``ONSET_WAIT`` while stopped, timeout
                             The move to ECHO_TRAIN is due 2 x ``SEQ_QUIET`` quiet      exemption, ``IRQ_STATUS.SIGNAL_LOST``
                             symbols after the burst. A third master is run again past  and ``CNT_SIGNAL_LOST``
                             its silence timeout and must not fail. A slave stopped the
                             same way arms while stopped, reads ``ONSET_WAIT`` 0 until
                             it runs and moves at the first symbol with energy. A pair
                             in DATA set by hand counts lost symbols past
                             ``SEQ_LOS_COUNT`` with ``ENABLE`` clear and leaves DATA at
                             the first boundary at which ``ENABLE`` is in force, and in
                             the control a burst while stopped restarts the count.
                             State, ``SEQ_STATUS`` and ``SEQ_COUNT`` read in every
                             frame against the test's own counts and the model.
``seq_erle``                 Two pairs of a master chip on the short echo loop through  ERLE check, monitors, master segments 1
                             segments 1 to 4 (1,500, 100 and 2,500 symbols), with a     to 5, FAIL cause 2
                             far-end source in the last 20 symbols of segment 3 as
                             the slave's answer. Pair 0
                             passes ``SEQ_ERLE_MIN`` 10 into DUPLEX_TRAIN, pair 1
                             fails 1,000,000 with cause 2. Monitors read in every
                             frame.
``seq_fail``                 Four pairs of a master chip on quiet channels, each handed MSE and ERLE checks, export timeout in
                             from a manual state to the sequencer with short segments.  DFE_EXPORT and SWITCHOVER, FAIL causes 2
                             Pair 0 fails the MSE check at the end of DUPLEX_TRAIN      to 4, ``IRQ_STATUS.FAIL``, ``irq_o``,
                             (cause 3), pair 1 passes it, enters DFE_EXPORT with the    the ways out of FAIL
                             export bank loaded from its feedback taps and fails at the
                             export timeout (cause 4), pair 2 fails at the export
                             timeout in SWITCHOVER, and pair 3 fails the ERLE check
                             (cause 2). Pair 0, handed FAR_TRAIN (segment 3) on its
                             quiet channel, returns to SILENCE without FAIL. Each move
                             is due in the frame that the segment or export count
                             gives. ``IRQ_STATUS.FAIL`` read in slot 44
                             before and slot 0 of the first FAIL frame, ``irq_o`` low
                             in slot 0 and high in slot 1, ``IRQ_SUMMARY`` in slot 4,
                             state and cause 40 frames later. Pairs 0 and 2 leave FAIL
                             by a pair reset, which clears the cause, pairs 1 and 3 by
                             a manual state, which keeps it.
``seq_export_timeout``       Three pairs of a master chip on quiet channels, with a     Export timeout against the export
                             testbench far end that sends scrambled export frames at    condition at one boundary, running and
                             the ADC, the first without the acknowledge. Its first good after a stop with ``ENABLE`` clear, FAIL
                             frame ends between the headers of the pair's second and    cause 4, silence in FAIL, precoder load
                             third export frames, so the export condition is first met  at SWITCHOVER
                             at export count 3,240. Pair 0, handed DUPLEX_TRAIN, is
                             moved to DFE_EXPORT by the sequencer with
                             ``SEQ_EXPORT_TIMEOUT`` 3,241 and must fail with cause 4 at
                             that boundary. Pair 1 is stopped with ``ENABLE`` clear in
                             its first manual DFE_EXPORT frame, passes a timeout drawn
                             from 1 to 3,240, and must fail at the first boundary at
                             which ``ENABLE`` is in force. Pair 2, the control, has the
                             timeout at 3,242 and must move to SWITCHOVER with
                             ``STATE_CHANGE`` alone and fail one frame later. The
                             condition must be unmet one frame before the planned one
                             and met in it. ``STATUS``, ``SEQ_STATUS``, ``SEQ_COUNT``,
                             ``EXPORT_STATUS`` and ``IRQ_STATUS`` read at fixed slots
                             around each boundary, ``irq_o`` in slots 0 and 1. Through
                             a shaper that passes x(n) to the DAC, the samples of the
                             last symbol formed before FAIL must be nonzero and those
                             of the next three zero. Only the control loads the
                             precoder's active bank. ``+CASES`` selects cases.
``seq_manual_segment``       Short segments, far end on or off and the ERLE check       Segment of a state set through
                             passing or failing, drawn from the seed. A manual          ``MODE.MANUAL`` for the role in force,
                             ECHO_TRAIN committed at the boundary at which a master     after a role change and after a commit
                             chip becomes a slave, a manual FAR_TRAIN at the boundary   of the present state
                             at which a slave becomes a master, and a manual ECHO_TRAIN
                             over a master's own segment 2, each then run by the
                             sequencer. The state, segment and start of ``SEQ_COUNT``
                             of every frame are planned from the specification, and
                             ``STATUS``, ``SEQ_STATUS`` and ``SEQ_COUNT`` are read
                             every frame.
``reset_commands``           Pairs 1 to 3 reset in turn while pair 0 carries DATA. In   Commands to a pair in reset, pending
                             each reset every request of ``PAIR_CMD`` is written alone  requests and a pair reset, the ``RESET``
                             and completes with PSLVERR, ``RESET`` with ``COMMIT`` too, flag
                             and ``RESET``, ``CLEAR_COUNTERS`` and both complete
                             without it. ``PAIR_CMD`` read after each write,
                             ``STATUS.IN_RESET`` in slot 45 of the last reset frame and
                             slot 1 after it, and the staged ``MODE`` never committed.
                             Then all requests pending when ``RESET`` is written,
                             ``RESET`` with ``COMMIT`` and ``PRE_LOAD`` to a running
                             pair, and ``RESET`` in slot 47, after which the ``RESET``
                             flag reads zero.
``snap_reads``               ``SNAP_REQ`` written in every slot with a read of the      Snapshots, reads waiting for the hold,
                             echo, FFE or DFE window right after it, on an updating     requests that meet, snapshot and pair
                             pair. FFE and DFE reads must complete in slot 0 of the     reset
                             next frame, echo reads with the next pass. ``SNAP_REQ``
                             with ``SNAP_RELEASE`` in one write, ``SNAP_REQ`` while in
                             force, an echo write while in force, a pair reset while in
                             force and in the frame of a request.
``coef_resets``              A pair reset written in every slot, with echo, FFE and DFE Coefficient access and a pair or global
                             accesses through the reset, one whose access phase starts  reset, ADC strobe during a pair reset
                             in slot 0 of the first frame after it and more through the
                             rest of that frame, an extra ADC strobe in the first reset
                             cycle, while another pair carries DATA. Six global resets
                             with a window access in frame 0 (refused) and one starting
                             in slot 0 of frame 1.
``fifo_rate_offset``         All pairs in DATA, then 1,000 frames with one pair's DAC   Sustained converter rate offset on one
                             strobes every 11 cycles and ADC strobes every 23. Its FIFO pair
                             errors, counters, ``IRQ_SUMMARY`` and ``irq_o`` must show,
                             and the other pairs stay bit-exact and free of errors.
``los_ref_move``             Slave chip, pairs 0 and 1 in manual DATA with a far-end    Loss of the far-end signal, SILENCE,
                             source. Pair 0, the reference, hands DATA to the           ``SIGNAL_LOST``, ``CNT_SIGNAL_LOST``,
                             sequencer, its far end goes silent, and after the loss     timing reference moving on the loss
                             count it returns to SILENCE with ``SIGNAL_LOST`` and the
                             counter. The reference moves to pair 1. Pair 0 waits for
                             onset and trains again when the far end returns.
``rx_commit_index``          One pair in manual DATA. ``RX_DATA_INDEX`` read in every   Receive DATA counter, receive half of
                             slot, a receive rate committed at an index 40 symbols      ``COMMIT_AT_INDEX``
                             ahead, ``STATUS.RX_BITS`` and the pending flag before and
                             after it, and the index read as zero outside DATA.
``mon_growth_hold``          One pair in manual DATA on its own echo. Data mode ends by Growth monitor held outside data mode
                             a commit of DUPLEX_TRAIN, by a commit of DFE_EXPORT and by and cleared in the first frame of a
                             the loss detector with ``SEQ_LOS_METRIC`` at zero, and     manual DATA run, after data mode ended
                             starts again after breaks of one and six frames.           without a pair reset
                             ``MON_PM_GROWTH`` is read early and late in the frames
                             around each change. It must hold the nonzero value of the
                             last data frame, read zero after the first update of a new
                             run and then the growth of symbol 0 from zero.
============================ ========================================================== ========================================

Note that an extra DAC strobe that is not balanced by a missing one moves the
strobe count ahead of the shaper for good. On a strobe grid where the FIFO runs
empty before each group of writes, such a strobe gives one underflow in every
frame that follows, as the discard rule keeps each sample at its count.

Planned tests
~~~~~~~~~~~~~

These cases are in the plan and wait for the units they need. Each is
listed in the known issues until it runs.

======================================= ===========================================================
Case                                    Test
======================================= ===========================================================
Decision-directed echo adaptation       DUPLEX_TRAIN and DATA back to back, bit-exact, ERLE and
                                        slicer MSE against the floating-point model. The
                                        ``b2b_duplex_*`` and ``b2b_data_*`` tests cover all but
                                        the bit-exact part.
Large first postcursor                  Feedback tap b_1 converges to the channel's value and the
                                        MSE monitor matches the model (``b2b_postcursor``)
Timing loop                             Phase word wander bounded over the long data-mode runs
                                        (``b2b_data_*``)
Export handshake by the sequencer       The move into DATA by the sequencer on a single chip,
                                        with the testbench sending the far end's marker at the
                                        ADC. ``seq_export_timeout`` sends export frames and
                                        covers the move into SWITCHOVER. Markers with 16 and 17
                                        bit errors are checked back to back
                                        (``b2b_marker_errors_*``) until then.
======================================= ===========================================================

Measured ERLE
~~~~~~~~~~~~~

The loop tests program the test shaper in both banks, ``NLMS_LEAK`` 8,
``NLMS_EPS`` 16, ``NLMS_MU_GEAR0`` to ``NLMS_MU_GEAR3`` 43690, 21845, 10923 and
2731, and ``NLMS_GEAR_LEN0`` to ``NLMS_GEAR_LEN2`` 4096, 4096 and 8192. These
were chosen by running the C model alone on the same channel. The smaller
last gear gains about 0.5 dB over the reset value of 5461. Measured with
seed 1 in the simulator, the ERLE over training symbols 25,000 to 30,000 is:

========================== ======= ===================== ==================================
Test                       Loop    ERLE, pairs 0 to 3    First 1,000-symbol window at 55 dB
========================== ======= ===================== ==================================
``ec_erle_short``          Short   57.45, 57.34, 57.41,  Ends at symbol 10,000
                                   57.45 dB
``ec_erle_medium``         Medium  57.12, 57.15, 56.71,  Ends at symbol 10,000
                                   56.91 dB
``ec_erle_long``           Long    57.91, 58.03, 57.85,  Ends at symbol 6,000
                                   58.03 dB
``ec_erle_short_clipping`` Short   56.75, 56.70, 56.79,  Ends at symbol 7,000
                                   56.83 dB
========================== ======= ===================== ==================================

The test shaper is scaled so that the DAC cannot clip (test loop
specification, section Shaper scale). Against the earlier figures, measured
with the clipping shaper on every loop, this gains about 0.6 dB on the short
loop and 0.4 dB on the long loop. The medium loop gains nothing and one of
its pairs loses 0.4 dB, so the smallest figure is still 56.7 dB, about 1.7 dB
above the target. Every figure stays 1.0 to 2.9 dB below the generator's
least-squares bound of 59.2 to 59.8 dB, which includes the noise. The first
window at 55 dB ends 3,000 symbols later than with the clipping shaper on
the short and medium loops. Through the clipping shaper 237 of the 120,435
DAC samples of each pair (0.2 %) saturate.

Back-to-back testbench
----------------------

The back-to-back testbench (``mz_b2b_tb``, ``dv/b2b/``) connects two
instances of ``mz_top`` on one clock through the loop channel of the test
loop specification. The first instance is the master chip and the second is
set to slave through ``CHIP_CTRL.ROLE``. Each chip has its own APB master,
converter strobe drivers and payload source and sink, which are the classes
of the top-level testbench. Both chips are reset together, so both frame
timers show the same slot.

Both testbenches take the clock from ``mz_tb_clock`` and place each chip with
``mz_tb_chip``, which connects ``mz_top`` to its own ``mz_tb_if``, holds the
inputs idle and the reset released until the test drives them, and fills the
observation points of every pair.

Channel
~~~~~~~

The channel is written in C (``dv/b2b/mz_b2b_channel.c``) and called over
DPI. It keeps every DAC sample of every pair, taken from ``dac_data_o`` in
the cycle after each DAC strobe, with the nominal cycle of that strobe. Each
ADC sample of a pair is formed when its strobe is driven, at the strobe's
nominal cycle plus the pair's offset tau_p plus three units of T/196608 per
step of ``pll_phase_o``, read in that cycle. It sums the pair's own DAC
samples through the echo table, the far end's samples on the same pair
through the channel table and, where a test adds NEXT, the three sibling
pairs' samples through their NEXT tables. Each product takes the table step
nearest its instant, with ties rounded up. The testbench then adds the noise
and rounds and saturates the sample as the test loop specification gives.
Strobe jitter moves neither instant. tau_p is drawn from the seed, below half
a symbol.

The tables are the T/256 tables in ``dv/tests/cases/b2b``, written by
``make loops`` (``dv/loops/mz_loops.py --b2b``). The NEXT table of pair q
into pair p uses the generator seeded with p and q, which draws the 64
coupling points first and their signs next. The postcursor loop is the short
loop's channel plus half of it one symbol later, so its first postcursor is
about 0.6 of the cursor.

The channel also returns the echo part and the rest of each sample
separately. The testbench follows the ADC FIFO order from the strobes, so
each phase-0 residual is paired with its sample. The full-duplex ERLE is the
ratio of the echo part, scaled by ``RX_GAIN``, to the residual less the rest.

Reference
~~~~~~~~~

The fixed-point model holds four pairs, which are pairs 0 and 1 of each
chip. For these ends the testbench runs the model in step with the design.
At the boundary that ends frame n it forms symbol n + 1 in the model's
transmitter from the state of frame n, the beat taken in frame n and the
export acknowledge of the model's own deframer, and it applies
``PRE_LOAD`` after that call. At slot 47 of frame n it makes the receive
and decision calls of symbol n with the two samples that the ADC FIFO
reference drained in that frame. It compares x(n) at ``tx_shp_sym``, dg and
the residual of both phases at ``rx_nlms_residual``, z(n) at ``rx_tcs_z``,
y(n), a(n) and e(n) at ``tcs_rx_dec``, the filtered symbols at
``rx_ec_xf`` and ``pll_phase_o`` with the model in every frame from
SILENCE on, and counts each. The model's floating-point receive chain runs
beside it on the same samples and the model's x(n), and it is the reference
of the MSE checks for these ends. The fixed-point model's own slicer MSE is
printed beside both. The full-duplex ERLE of the model's residuals is formed
in the same way as the design's. Note that the channel samples every end at
the design's phase word, so once the design and the model part, the model's
figures are those of the model on the design's sampling instants.

For pairs 2 and 3 the reference of the MSE checks is a floating-point
equalizer of the testbench (``dv/b2b/mz_b2b_float.c``): the 32-tap T/2
equalizer with the fixed reference tap, the 64-tap feedback equalizer on
2-PAM decisions, the modulo slicer in data mode, and both LMS updates, fed
with the residuals seen at ``rx_nlms_residual``. Because the far end's
precoder is the design's, neither float reference needs a precoder of its
own.

In data mode the model's decision unit decodes its own y(n), which is
compared with the design's, with the model's trellis decoder. Each beat
that the model gives for a frame enters a reference of the 16-beat receive
FIFO at slot 45 of that frame, ahead of the beats taken in slots 46 and 47,
and every beat that leaves ``rx_payload_data_o`` is compared, with its bit
count, against that reference. The sink never takes a beat in slot 45, so
that the reference does not have to choose between a pop and an entry in
one cycle. Every pair's received beats are also compared with the far
end's accepted transmit beats, at the one offset that lines them up.

Bring-up
~~~~~~~~

The tests of the table below that start with ``b2b_data``, ``b2b_duplex``,
``b2b_postcursor`` and ``b2b_rx_backpressure`` do not use the sequencer.
Each sets the states through ``MODE.MANUAL`` and commits both chips in the same frame, in the order of
the startup specification: SILENCE, then master ECHO_TRAIN with the slave
in FAR_TRAIN, then the reverse, then master ECHO_TRAIN again, then both in
DUPLEX_TRAIN. The data tests then commit DFE_EXPORT, read each end's
feedback taps through the DFE window, write them rounded to the far end's
precoder staging bank with ``PRE_LOAD``, and commit DATA on both chips at
one boundary. SWITCHOVER and the export handshake are not used.

Every chip gets the test shaper in both banks, the step settings of the
loop tests with gear lengths of 1,536 symbols, ``SEQ_GUARD`` 64,
``RX_FFE_CTRL.START`` 256, ``RX_DFE_CTRL.MU_SHIFT`` 8,
``RX_FFE_CTRL.MU_SHIFT`` 6 on the short loop and 2 on the others, and 3 bits
per symbol. The reference tap holds the unit cursor of the receiver
specification, 1 divided by ``RX_GAIN`` and by the peak response of the
channel table to one symbol through the test shaper (``+REF_SHARE`` scales
it, ``+REF_TAP`` changes the tap). Each end of pairs 0
and 1 reports, every 1,000 training symbols, how many of the model's 2-PAM
decisions match the far end's symbols at the best lag, and
``+SHOW_RESPONSE`` adds the symbol response measured by correlation. The segments are shortened to
1,000, 6,000, 6,000 and 3,000 symbols (``+SEG2`` to ``+SEG5`` change them),
and the data tests measure 3,000 DATA symbols after 500
(``+DATA_SYMBOLS``). ``+ERROR_LIMIT`` raises the error limit of 50.

Model link
~~~~~~~~~~

``make b2b-model`` runs the data-test bring-up on the C model alone, in a
few seconds of one core, so that you can try a change to the link before a
back-to-back run. Its four pairs are pairs 0 and 1 of each chip, on the same
channel tables, noise, sampling offsets and plan as ``b2b_data_short``,
with the precoders loaded from the far ends' exported taps in DFE_EXPORT.
NEXT comes only from the sibling pair that the model holds, not from three.
For every end it prints and checks the data-mode slicer MSE against the
model's floating-point chain (within 0.5 dB), the decoded beats against the
far end's payload (none wrong) and the phase wander (4,096 peak to peak).
It also prints the cursor of y(n) and the slicer MSE over the last 1,000
DUPLEX_TRAIN symbols, and the DATA error of y(n) against the far end's
levels at the best lag, modulo 2, which stays meaningful when the slicer's
decisions are wrong. ``B2B_MODEL_LOOP`` selects the loop, and
``B2B_MODEL_ARGS`` passes ``-seed``, ``-bits``, ``-share`` (the reference
tap as a share of the unit cursor), ``-seg5``, ``-data``, ``-offset`` (one
sampling offset tau_p for every pair, in units of T/196608), ``-ffe-mu``
and ``-dfe-mu`` (``RX_FFE_CTRL.MU_SHIFT`` and ``RX_DFE_CTRL.MU_SHIFT``),
``-ffe-mu-data`` (the equalizer's shift from the first DATA symbol on),
``-ideal-echo`` (echo left out of the ADC sample and the canceller frozen)
and ``-no-next``.

``make b2b-duplex-model`` runs the bring-up of ``b2b_duplex_*`` on the C
model alone, on pair 0 of each chip without NEXT. For both ends it prints
the ERLE of residual_0 at the end of the final echo training and in the last
2,000 DUPLEX_TRAIN symbols, the DUPLEX_TRAIN slicer MSE of both chains, and
how far the phase word moved after echo training, and it checks the
full-duplex ERLE against the test's limit of 1 dB below the training ERLE.
``B2B_MODEL_ARGS`` passes ``-seed``, ``-seg2`` to ``-seg5`` (1,000, 6,000,
6,000 and 3,000 by default, as in the tests), ``-kp``, ``-ki``,
``-no-integrator``, ``-hold`` (the sampling phase held from the end of each
end's echo training) and ``-phase`` (one fixed phase word for both ends,
with no sampling offset).

Sequencer bring-up
~~~~~~~~~~~~~~~~~~

The startup tests (``b2b_startup``, ``b2b_l1_*``, ``b2b_los_*`` and
``b2b_marker_errors_*``) run both chips through the sequencer. After the
settings above, every pair gets the segment registers of the table below
with ``MODE.MANUAL`` clear and a ``COMMIT``, and then ``SEQ_CTRL.ENABLE`` is
written on all eight pairs in one frame. NEXT is off unless you add ``+NEXT``.

=========================== ================ =============================================
Register                    Value            Reason
=========================== ================ =============================================
``SEQ_QUIET``               64, 512 in the   The loss tests need a guard longer than the
                            loss tests       detection time plus a round trip
``SEQ_SEG2``                300, 4,096 in    300 is not checked, and below the echo
                            the loss,        canceller's 384-symbol hold, so it does not
                            dropout and      train. The other tests need the slave's loop
                            clock offset     and PLL settled (``+SEG2=4096``)
                            tests
``SEQ_SEG3``, ``SEQ_SEG4``  3,000
``SEQ_SEG5``                2,000
``SEQ_GUARD``               64
``SEQ_SILENCE_TIMEOUT``     4,096 +          A slave restarted in the master's segment 2
                            ``SEQ_SEG2`` +   must still reach its guard
                            2 x
                            ``SEQ_QUIET``
``SEQ_EXPORT_TIMEOUT``      12,000           5,000 in the marker error tests, about 500
                                             symbols after the other pairs reach DATA
``SEQ_ERLE_MIN``            1                The monitors' ratio after 3,000 training
                                             symbols is below 10 (see the known issues)
``SEQ_MSE_MAX``             0x04000000       -12 dB, above the -14 to -21 dB that the
                                             model's monitor showed after DUPLEX_TRAIN
``SEQ_LOS_COUNT``           64
=========================== ================ =============================================

``+SEG2`` to ``+SEG5``, ``+ERLE_MIN``, ``+MSE_MAX`` (hexadecimal),
``+FFE_MU`` and ``+DFE_MU`` change these for a run by hand, and
``+ED_LEVEL`` (hexadecimal) sets ``SEQ_ED_LEVEL``, which otherwise keeps its
reset value.

The startup tests wait up to 6,000 symbols after the last segment for every
pair to reach DATA, because the export handshake alone takes about 3,300
symbols on the short loop (seed 1).

The model's sequencer (``mz_model_seq_symbol``) runs for pairs 0 and 1 of
each chip at every boundary, fed with the model receiver's dg_0(n),
residual_0(n), e(n), growth, data index and export flags, the model
transmitter's DATA flag, and an ``ACK_SENT`` that the testbench sets when
the model sends the last symbol of an export frame whose header has the
acknowledge bit. The model's state then drives the model's transmitter
and receiver. At its export entry the testbench loads the model's export
bank from the model's feedback taps, at its entry into SWITCHOVER it applies
``PRE_LOAD``, and every coefficient that the model's deframer completes is
written into the model's staging bank. ``SEQ_CTRL.ENABLE`` written in frame
k is given to the model after its call for frame k, so that the pair leaves
IDLE at the end of frame k + 1.

The design's state is read from ``ctl_cfg_i.state`` of each ``mz_pair`` in
slot 24 of every frame. On pairs 0 and 1 it must equal the model's state in
every frame. On pairs 2 and 3 every change must be a move of the startup
order. Every change is printed with its frame, and the model's monitors are
printed at each of its moves.

A drop corrupts the channel at the receiving end of pairs 0 and 1 by
inverting the far-end part of each ADC sample for the symbols chosen. The
samples are taken 25 frames after the far end's model forms the symbol,
because on the short loop a symbol is decided 32 frames after it is formed
and the samples that carry it to the slicer are written seven frames before
the decision. For an export frame the burst covers its bits 500 to
523, inside the coefficient field, so that the frame is received with a
bad CRC. For the marker it inverts 4 single symbols, 8 apart from bit 20.
The training descrambler turns each wrong decision into three bit errors,
so the marker arrives with at most 12 of the 16 errors that the detector
accepts. Inverting the samples of one frame leaves the slicer input near
zero, so not every corrupted symbol is decided wrongly. The test prints how
many were, at the lag of the agreement report, and fails if none was.
``+DROP_TO`` names the receiving chip (0 master, 1 slave),
``+DROP_FRAME`` the index of the far end's export frame, ``+DROP_MARKER``
the marker, and ``+LATE`` with ``+LATE_BY`` lengthens one chip's
``SEQ_SEG5`` to change the order of arrival.

The marker error tests invert whole far-end symbols on the wire instead, so
that you choose the exact bit errors. The shaper forms (h x + 2^9) >> 10
with x = +-2^10 for a 2-PAM symbol, so inverting symbol m moves sample p of
symbol m + k (k = 0 to 23) by exactly -2 s h[4k + p], where s is the sign of
the symbol sent. The testbench adds the channel response of
these changes to the far-end part of every ADC sample at the receiving end
(``dv/b2b/mz_b2b_flip.c``), while the far end's own echo path keeps the
symbol it sent. The first read of the far end's DAC FIFO (symbol 1, phase 0,
after the start in frame 1) gives the nominal cycle of each sample, so the
flips hold for the first run after the global reset with no DAC underflow.

The training descrambler turns a wrong symbol at marker bit b into errors at
bits b, b + k and b + 15, where k is 14 when the far end is the master and 11
when it is the slave, and errors past bit 127 are not tested by the
detector. Pair 0 of the receiving chip gets 16 bit errors and pair 1 gets 17:

=========== ============================== ======================================
Placement   Symbols inverted               Bit errors
=========== ============================== ======================================
Spread      4, 28, 52, 76, 100 and 120     3 from each of the first five, 1 from
            (pair 0), 113 instead of 120   120 (pair 0) or 2 from 113 (pair 1)
            (pair 1)
End         Solved from the last bit up    Exactly the last 16 (pair 0) or 17
            for the errors wanted          (pair 1) bits of the marker
=========== ============================== ======================================

The test keeps the model receiver's decision of every far-end symbol at the
lag of the agreement report, descrambles the marker from them and fails
unless exactly the inverted symbols were decided wrongly and the marker
carries the planned errors. ``+FLIP_TO`` names the receiving chip,
``+FLIP_AT`` the placement (``spread`` or ``end``) and ``+EXPORT_TIMEOUT``
changes the timeout for a run by hand.

Tests
~~~~~

========================= =============================================================
Test                      What it checks
========================= =============================================================
``b2b_data_short``        Data mode on the short loop with NEXT, four pairs each way.
                          Slicer MSE within 0.5 dB of the float model over 3,000
                          symbols, every received beat equal to the model decoder's
                          beat and to the far end's payload, no overrun. The phase
                          word moves and wanders at most 4,096 (1/16 symbol) peak to
                          peak over the data run.
``b2b_data_medium``       As ``b2b_data_short`` on the medium loop
``b2b_data_long``         As ``b2b_data_short`` on the long loop
``b2b_postcursor``        Postcursor loop with NEXT. Slicer MSE within 0.5 dB of the
                          float model over the last 1,000 DUPLEX_TRAIN symbols. b_1
                          read in DFE_EXPORT equal to the fixed-point model's on
                          pairs 0 and 1 and within 0.02 of the float equalizer's on
                          pairs 2 and 3. ``MON_PWR_E`` within 0.5 dB of the float
                          model's leaky average with the same shift.
``b2b_duplex_short``      Full-duplex training without NEXT. ERLE and slicer MSE over
                          the last 2,000 DUPLEX_TRAIN symbols, ERLE within 0.1 dB of
                          the fixed-point model's and not more than 1 dB below that
                          of the last 2,000 symbols of the final echo training, MSE
                          within 0.5 dB of the float model, and the
                          slicer input power in every 500-symbol window of
                          DUPLEX_TRAIN at least half that of the first window.
``b2b_duplex_medium``     As ``b2b_duplex_short`` on the medium loop
``b2b_duplex_long``       As ``b2b_duplex_short`` on the long loop
``b2b_rx_backpressure``   Data mode on the short loop. The sink is held from an empty
                          FIFO for 16 symbols, so that the reference reaches exactly
                          16 beats with none lost, then for 40 symbols, past the depth.
                          Every beat and its bit count against the FIFO reference,
                          ``CNT_RX_OVERRUN`` equal to the beats the reference drops,
                          and ``IRQ_STATUS.RX_OVERRUN`` set.
``b2b_startup``           Both chips from IDLE to DATA through the sequencer, the
                          export handshake, the marker and SWITCHOVER. Every state
                          against the sequencer model, no FAIL and
                          ``SEQ_STATUS.FAIL_CAUSE`` 0, ``CNT_EXPORT_GOOD`` and
                          ``CNT_EXPORT_BAD`` equal to the model's counts, and
                          600 DATA symbols with every beat against the model's
                          decoder.
``b2b_l1_frame*``         As ``b2b_startup`` with the far end's first or second
                          export frame dropped on the way to the slave
                          (``_to_slave``) or the master (``_to_master``). The drop
                          must take place, and the model must count the frame as
                          bad.
``b2b_l1_marker_to_*``    As ``b2b_startup`` with 12 bit errors in the marker on
                          the way to one chip
``b2b_marker_errors_*``   Startup as ``b2b_startup`` with the far end's marker
                          inverted on the way to the slave, spread (``_spread``), or
                          to the master, in its last bits (``_end``). Pair 0, with
                          16 bit errors, must find it (``FAR_MARKER`` and
                          ``SEQ_STATUS.RX_DATA`` set) and, with its transmitter
                          already sending DATA symbols, enter DATA two frames after
                          the frame that decides the marker's last symbol.
                          Pair 1, with 17, must stay in SWITCHOVER with
                          ``FAR_MARKER`` and ``RX_DATA`` clear, and enter FAIL
                          exactly ``SEQ_EXPORT_TIMEOUT`` frames after its entry into
                          DFE_EXPORT, with ``IRQ_STATUS.FAIL`` clear in slot 44
                          before and set in slot 0 of the first FAIL frame,
                          ``irq_o`` low in slot 0 and high in slot 1, and
                          ``FAIL_CAUSE`` 4. Its far end must leave DATA for
                          SILENCE with ``CNT_SIGNAL_LOST`` 1 and
                          ``IRQ_STATUS.SIGNAL_LOST`` set. ``PAIR_CMD.RESET`` must
                          then clear the cause and the flags, and the master end of
                          pair 1 must reach ECHO_TRAIN again. The pair that missed
                          the marker decodes no beat, every other pair of pairs 0
                          and 1 at least 300, all equal to the model's decoder, and
                          no other pair enters FAIL.
``b2b_l1_*_late``         The first export frame dropped on the way to one chip,
                          with the other chip's ``SEQ_SEG5`` 1,500 symbols longer,
                          so that the frames of the two ends arrive in the other
                          order
``b2b_los_*``,            Startup to DATA, 600 DATA symbols, then ``PAIR_CMD.RESET``
``b2b_dropout_*``         of pair 0 on the master (``_master``) or the slave, which
                          leaves IDLE at once or, in ``_late``, 3,000 frames later
                          with ``SEQ_CTRL.ENABLE`` cleared meanwhile. The dropout
                          tests instead cut the far-end signal to one chip for
                          1,000 frames. ``SEQ_SEG2`` is 4,096, ``SEQ_QUIET`` 512 and ``SEQ_ED_LEVEL``
                          0x00100000, above the residual of the shortened echo
                          training. The end that loses the signal
                          must return to SILENCE with ``CNT_SIGNAL_LOST`` 1 (both
                          ends in the dropout tests), both
                          ends must reach DATA again with no FAIL, and pairs 1 to
                          3 must stay in DATA, pair 1 bit-exact with the model.
                          On the slave chip ``pll_ref_pair_o`` and
                          ``pll_ref_hold_o`` are read in slot 40 of every frame:
                          hold high in the frame in which pair 0 is lost, the
                          reference on pair 1 with hold high one frame later,
                          hold low the frame after, and the reference back on
                          pair 0 after its first FAR_TRAIN frame. The check
                          stops there, or earlier when another pair of the
                          slave chip leaves its usable states, and is made
                          again in the last frame when every pair is in DATA.
``b2b_freq_plus100``,     As ``b2b_startup`` with the slave's clock 100 ppm fast
``b2b_freq_minus100``     (``+PPM=100``) or slow through the PLL of the receiver
                          specification, section Clock offset back to back,
                          ``SEQ_SEG2`` 4,096 so that the PLL locks in segment 2,
                          and 2,000 DATA symbols. Every received beat equal to the far
                          end's payload and to the model's decoder, hold low
                          through DATA with the reference on pair 0, the PLL's
                          error within 5 % and 50 words of its locked value, and
                          ``RX_TIMING_INT`` zero on every pair but the reference of
                          each chip.
``b2b_freq_ref_late``     As ``b2b_freq_plus100`` with pair 0 of both chips started
                          400 frames late, the slave's pair held in reset until
                          then. The reference must leave pair 0 and come back to it.
``b2b_freq_ref_reset``    As ``b2b_freq_plus100`` with the slave's pair 0 held in
                          reset and the master's pair 0 never started. Pairs 1 to 3
                          carry the data, and the reference must be pair 1.
``b2b_l2_rate``           Startup to DATA, then 5 bits per symbol committed with
                          ``COMMIT_AT_INDEX`` at the master's ``TX_DATA_INDEX`` plus
                          200 for the master's transmitter and the slave's receiver
                          of pair 0 (``+NEW_BITS`` changes the rate). The slave's
                          sink is held for 40 symbols from 20 symbols before the
                          change. Every beat and its bit count against the model,
                          which changes its rates at the same index, beats with the
                          new count seen, and ``CNT_RX_OVERRUN`` equal to the
                          reference's drops, which must not be zero.
``b2b_uc1``               Use case 1. Startup to DATA at 6 bits per symbol (128-PAM)
                          on every pair, with the one-cycle strobe jitter of the
                          strobe drivers and the sink ready in about 70 % of the
                          cycles. Over 2,000 DATA symbols in CI, or the required
                          40,000 with ``+FULL`` (``+UC1_SYMBOLS`` sets any length),
                          ``EC_PROD_TOTAL`` and ``EC_UPD_TOTAL`` of every pair
                          must grow by exactly 768 per symbol, ``EC_PROD_LAST`` and
                          ``EC_UPD_LAST`` read 768 at both ends of the run, the
                          converter counters stay 0 and ``CNT_RX_OVERRUN`` equals the
                          reference's drops. The four counters of a pair are read
                          from slot 6 of one frame, after the pass's counts are
                          loaded, so that they belong to one pass. The slicer MSE
                          of every pair is printed beside the float model's. The
                          work counters must also follow the passes of the echo
                          canceller: 768 products in every pass and 768 updates in
                          every pass whose update conditions hold, which the
                          testbench works out for every end from the state, F(n)
                          and the segment guard of each symbol.
``b2b_uc4``               Use case 4. Startup to DATA, then pair 3 changes to
                          4 bits per symbol at one index (master transmitter, slave
                          receiver), the master swaps its pair 3 shaper banks, which
                          hold the same taps, and the slave resets its pair 3.
                          Meanwhile a snapshot of every set of slave pair 0 is
                          requested, ``SNAP_IN_FORCE`` must read set two frames
                          later, and the FFE and DFE windows and the first 16 echo
                          taps of each phase, read twice 20 frames apart, must
                          equal the model's held values. Pairs 0 to 2 must stay in
                          DATA, pairs 0 and 1 bit-exact with the model.
========================= =============================================================

Every test also makes the comparisons with the fixed-point model above in
every frame, and on pairs 0 and 1 it checks the ERLE over the last 2,000
symbols of each end's final echo training against the model's, within
0.1 dB. The tests are listed in ``dv/b2b/tests.list`` and run in
``make test`` like every other testbench. A full run is about 20,000 frames. A whole run of
``b2b_data_short`` on the present design, with the error limit raised so
that it ran to the end, took 160 s on one core. To run one by hand, use the simulator script of
``tools/`` with the file lists ``rtl/mz_rtl.f``, ``rtl/mz_sim_models.f``,
``rtl/mz_checkers.f`` and ``dv/b2b/tb.f``, the C sources
``dv/model/mz_model.c``, ``dv/b2b/mz_b2b_channel.c``,
``dv/b2b/mz_b2b_float.c`` and ``dv/b2b/mz_b2b_flip.c``, and the top
``mz_b2b_tb``.

Lengths
~~~~~~~

The tests of ``make test`` are shortened so that they fit in ``make ci``.
``make link`` runs the data, full-duplex, startup and use case 1 tests at
full length, as listed in ``dv/b2b/link.list``, outside ``make ci``. The
lengths in symbols are:

======================= ================ =============== ================ ================
Length                  Specification    ``make test``,  ``make test``,   ``make link``
                                         manual          sequencer
                                         bring-up        bring-up
======================= ================ =============== ================ ================
``SEQ_SEG2``            16,384           1,000           300              16,384
``SEQ_SEG3``            16,384           6,000           3,000            30,000
``SEQ_SEG4``            32,768           6,000           3,000            32,768
``SEQ_SEG5``            32,768           3,000           2,000            32,768
Final echo training,    30,000 (ERLE     6,000           3,000            32,768 and
master and slave        target)                                           30,000
DATA                    40,000 (use      500 and 3,000   600 (2,000 in    40,000
                        case 1)                          ``b2b_uc1``)
======================= ================ =============== ================ ================

The specification column gives the reset values of the segment registers,
whose range is 1 to 2^20 - 1. ``make link`` raises ``SEQ_SEG3`` above its
reset value because it is the slave's final echo training, and keeps the
other segments at their reset values. ``b2b_uc1`` in ``make link`` adds
``+NEXT`` and ``+FULL``, so that it runs use case 1 as required, with NEXT
on every pair. Both targets keep the relaxed ``SEQ_ERLE_MIN`` and
``SEQ_MSE_MAX`` of the sequencer bring-up.

Segment 2 is the one length of ``make test`` that falls below what the
specification requires. It must be long enough for the slave's timing loop
to settle, which 1,000 symbols are not on the short loop, and at 300 symbols
it is also shorter than the echo canceller's 384-symbol hold, so the
master's preliminary echo training makes no update. The specification sets
no other lower bound on a segment, and the 30,000 training symbols are where
the ERLE target is measured, not a minimum. The DATA runs of ``make test``
are kept as they are, because a shorter run would let known failures pass
unseen (``b2b_uc1`` leaves DATA about 1,500 symbols into its run).

Running the tests
-----------------

The tests are listed in ``dv/tests/tests.list``, one per line, as a name, a
seed and any further plusargs. The testbench is built from ``rtl/mz_rtl.f``,
``rtl/mz_checkers.f``, ``dv/tb.f`` and the model source
``dv/model/mz_model.c``. From the repository root:

.. code-block:: sh

   make test

This runs every line of the list in the simulator with the design started
from random state, runs the first seed of each test once more from the
simulator's unknown initial state, and prints the result of each run and a
closing count. The simulator's own commands are in ``tools/``. To run one test
by hand, pass ``+TEST=<name>`` and ``+SEED=<n>``. ``+SYMBOLS=<n>`` changes the
length of ``tx_pam_all`` (symbols per rate), ``tx_long_jitter``,
``tx_modulo_boundary`` (the most symbols per rate) and the ``ec_erle_*`` tests
(training symbols).

Known failures
~~~~~~~~~~~~~~

A test that fails for a known reason is listed in
``dv/tests/known_failures.list`` with the checks that it may fail and the
reason. ``make test``, ``make link`` and ``make coverage`` count a failed run
of a listed test as a known failure, which does not fail the step, only when
all of these hold:

- the run ended with the testbench's failure line,
  ``TEST FAILED: NAME (N errors)``, and not with a time-out, a crash, the
  watchdog or the error limit
- it printed at least one error, and exactly as many error messages as the
  failure line counts
- every error message names one of the checks listed for the test

Any other failure of a listed test fails the step, so a lost agreement with
the model is never passed as known. A listed test that passes, or a listed
check that no longer fails, is reported so that it can leave the list. The
count is made by ``dv/mz_count_runs.py`` from each run's result line and the
error messages kept beside its log.

Every error of the back-to-back testbench starts with the name of its check
in brackets. A check of one end also names the end, ``m`` for the master or
``s`` for the slave followed by the pair (``[payload.s3]``). In the list you
name a check for every end (``payload``), for the ends of one chip
(``payload.s``) or for one end (``payload.s3``). The back-to-back tests stop
at 1,000 errors instead of 50, so that the expected errors of a known
failure never end a run before the comparison with the model and the closing
checks have reported. The top-level and unit testbenches do not name their
checks, so a test of theirs cannot be listed.

=================== ===========================================================
Check               Fails when
=================== ===========================================================
``model``           A value, state, export count, snapshot word or decoded beat
                    differs from the fixed-point model and its decoder, or an
                    ERLE differs from the model's by more than 0.1 dB
``float_mse``       The slicer MSE lies more than 0.5 dB from the floating-point
                    reference (``float_b1`` and ``float_mon`` for b_1 and
                    ``MON_PWR_E`` in ``b2b_postcursor``)
``mse_window``      An MSE window holds no symbol
``duplex_erle``     The full-duplex ERLE falls more than 1 dB below the training
                    ERLE
``erle_window``     No training or full-duplex ERLE was measured
``slicer_power``    The slicer input power falls by more than 3 dB in
                    DUPLEX_TRAIN
``power_window``    Fewer than two slicer power windows were measured
``wander``          The phase word wanders past the test's limit (``timing``
                    when it does not move at all)
``payload``         Received beats differ from the far end's payload, or too
                    few of them line up with it
``payload_none``    No received beat lines up with the far end's payload
``beats``           Fewer beats than the test needs are compared with the
                    model's decoder
``work_counters``   ``EC_PROD_*`` or ``EC_UPD_*`` differ from 768 products in
                    every pass and 768 updates in every pass whose update
                    conditions hold
``uc1_updates``     The echo canceller does not update in every symbol of the
                    use case 1 run
``to_data``         A pair is not in DATA when the test expects every pair there
``fail``, ``order`` A pair enters FAIL, or moves against the startup order
=================== ===========================================================

The other checks are named after what their test controls (``reference``,
``pll``, ``integrator``, ``loss``, ``other_pairs``, ``drop``, ``rate``,
``overrun``, ``backpressure``, ``converters``, ``snapshot``, ``shaper``,
``marker``, ``status``, ``state``, ``irq``), and the testbench's own
consistency checks are ``testbench``, ``setup``, ``apb``, ``channel``,
``model_calls``, ``unknown``, ``pulses`` and ``dac_grid``.

The echo paths and the test shaper in ``dv/tests/cases/`` are generated. To
write them again and print the generator's checks:

.. code-block:: sh

   python3 dv/loops/mz_loops.py

The same testbench runs in Verilator 5.052, which also measures line and
branch coverage of the RTL:

.. code-block:: sh

   make coverage

To build and run a single test in Verilator:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --top-module mz_tb \
     -f rtl/mz_rtl.f -f rtl/mz_checkers.f -f dv/tb.f dv/model/mz_model.c
   obj_dir/Vmz_tb +TEST=tx_pam_all +SEED=1

Verilator stops at the first ``$error`` unless you add
``+verilator+error+limit+<n>`` to the run.

Echo canceller unit testbench
-----------------------------

The unit testbench ``mz_ec_tb`` (``dv/unit/ec/``) drives the echo canceller
``mz_ec`` alone, with its checker and the RAM wrapper's checker bound, and
compares it with the model's unit-level pass (``mz_model_ec_unit_pass`` in
``dv/model/mz_model_echo.c``), which shares its arithmetic with the model's
per-symbol call. The testbench keeps its own frame timer and plans each frame
at its boundary: x(n) and the ``on`` flag, the pair state, xf_0(n) and xf_1(n)
pulsed in a random slot, both deltas with the update and decision flags, and
``EC_CTRL.FREEZE``. The snapshot hold and the coefficient accesses change in
random cycles. Inputs that carry nothing in a cycle (the step bus between its
loads, xf between pulses, an idle request bus) are driven with random values.

Pass n runs in the model in slot 1 of frame n + 1, after the last access that
pass n serves, and its pulses are compared in slot 12: echo_0(n) in slot 33 of
frame n, echo_1(n + 1) in slot 9 and the counts in slot 4 of frame n + 1. A
pulse in any other slot, or with the wrong phase, is an error. Every echo
window access must complete exactly two slots after the first read of its row
on or after its first cycle. A read must return the coefficient that the model
gives for the serving pass, and a write is passed to the model when it
completes. An access that is waiting, or issued, while the pair is in reset
must complete at once with an error.

The testbench follows these rules where the canceller's inputs come from other
units in the chip:

- Updates are held for the 385 passes after each clearing pass, as F(n)
  holds them in the chip, and xf is zero in every frame in which the pair is
  in reset. So no value held across a reset reaches a coefficient.
- ``EC_CTRL.FREEZE`` is set only in frames whose update flag is clear.
- Pulses in a cycle in which ``ctl_cfg_i.in_reset`` is high are not compared.
  The clearing pass must give echo_1 and counts of zero in the frame after it.

================================ =============================================================
Test                             What it checks
================================ =============================================================
``ec_random``                    4,000 passes with random regimes of x, xf, deltas, update and
                                 source flags, snapshot holds, accesses and pair resets
``ec_saturation``                x at its top value, large window writes that drive lanes to
                                 both rails and the estimate to both rails, residual updates
                                 to the top coefficient rail and decision updates to the
                                 bottom one. Fails unless the model reports all six rails.
``ec_apb_every_slot``            Reads and writes issued in every slot for a tap of every row,
                                 all 4,608 combinations served without error
``ec_reset_clearing``            Pair resets requested in every slot, accesses waiting when
                                 a reset begins, long runs with updates before some resets,
                                 and two global resets in mid-run
``ec_random_lanes4``             As ``ec_random`` with 3,000 passes on a build with
                                 ``LANES`` = 4. Fails on any other build.
================================ =============================================================

The tests are listed in ``dv/unit/ec/tests.list`` as a name, a seed and any
further options of the run. The ``LANES`` = 4 build is a parameter override
of the testbench top (``-GLANES=4``). The file list ``dv/unit/ec/tb.f`` holds
paths from the repository root. To run a test in the simulator, pass the
file list and ``dv/model/mz_model.c`` with ``--top mz_ec_tb``,
``+TEST=<name>`` and ``+SEED=<n>`` (the simulator's commands are in
``tools/``). In Verilator 5.052:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --top-module mz_ec_tb \
     -f dv/unit/ec/tb.f dv/model/mz_model.c
   obj_dir/Vmz_ec_tb +TEST=ec_random +SEED=1 +verilator+error+limit+1000000

Add ``-GLANES=4`` to the build for ``ec_random_lanes4``. The testbench prints
its progress every 500 passes and ends with ``TEST PASSED: <name>`` or
``TEST FAILED: <name> (<n> errors)``, and a failed run exits with a nonzero
status.

Viterbi decoder unit testbench
------------------------------

The unit testbench ``mz_viterbi_tb`` (``dv/unit/viterbi/``) drives the trellis
decoder ``mz_tcs_viterbi`` alone, with its checker bound, from its own frame
timer. Each receive DATA symbol is formed by the model's transmit path
(scrambler, trellis encoder and mapper) from a random payload beat, moved by a
random number of turns of the extended constellation and given noise, then
pulsed on ``sym_i`` in slot 39. Between pulses ``sym_i`` carries random values.
The same y goes to the model's decoder (``mz_model_vit_symbol``), whose beat is
expected in slot 45 of the frame 48 symbols later and whose growth is compared
in symbol order. A beat in any other slot or frame is an error. Beats are also
compared with the payload where every symbol from 16 before the beat to the one
that releases it had a noise peak of h/2 or less and did not saturate.

Noise peaks run from zero to eight times h. They are taken from a fixed list,
swept upward in steps of h/2, or drawn at random, depending on the test. A few
symbols are placed eight turns out so that y saturates, and some streams start
with the far end's coder already running. ``clear_i`` is high outside the
streams. It rises after the last symbol of a stream in any slot but 45, and
falls before the first symbol of the next. A beat due after the clear starts
must not appear.

================================ =============================================================
Test                             What it checks
================================ =============================================================
``vit_random``                   Eight streams, two at each rate, with both far-end roles and
                                 random noise regimes. At least 2,000 beats at each rate, and
                                 payload checks at every rate.
``vit_ties``                     y held on points and midpoints, alternating between two
                                 subsets and on multiples of h. At least 1,000 tied
                                 add-compare-selects and 100 symbols with a tied best state,
                                 as counted by the model.
``vit_wrap``                     16,000 symbols of high noise and uniform y with the rate
                                 changing. The best metric wraps at least 40 times.
``vit_rate_change``              The rate changes every one to five symbols. Each beat must
                                 carry its own symbol's bit count, with at least 500 changes
                                 between beats.
``vit_clear``                    60 streams of 1 to 150 symbols, clears in at least 30 slots,
                                 and at least 10 clears that discard beats
``vit_noise_random``             Eight streams, two at each rate, with a noise peak drawn at
                                 random for each regime, a quarter of them h/2 or less. At
                                 least 2,000 beats and a payload check at each rate, and at
                                 least 200 symbols in each band of h from 0 to 8h.
``vit_noise_b3`` to              Three streams at one rate (3, 4, 5 or 6 bits), the noise
``vit_noise_b6``                 peak swept from 0 to 8h in steps of h/2 and over again. At
                                 least 5,000 beats, none at another rate, a payload check,
                                 and at least 80 symbols at each step of the sweep.
``vit_start``                    24 streams of 60 to 300 symbols, each after a clear. The
                                 first 17 symbols of every stream lie on the subset points of
                                 a path from state 5, on which every path from state 0 costs
                                 14,304. The model's best metric after them must be 14,304 at
                                 every rate, and the design's growths and beats must follow
                                 the model's.
================================ =============================================================

The path of ``vit_start`` comes from
``dv/unit/viterbi/mz_viterbi_start_path.py``, which applies the trellis and
branch-metric rules of the receiver specification to every path from the other
states, sent on its subset points, and keeps those that every path from state
0 misses by most. On this path the start metric of 16,256 is all that keeps
the path from state 5 from winning, so a decoder that starts the other states
at 14,304 or less gives other growths and beats. Run with a copy of the model
whose start rule was changed, ``vit_start`` fails for start metrics of 0,
8,128, 12,000, 14,000, 14,303 and 14,304, for state 15 favoured in place of
state 0, for metrics kept across a clear and for 65,535, and passes for
14,305, 15,000, 16,255, 16,257 and 16,384. Of the other tests, run on their
first seeds, ``vit_random``, ``vit_ties``, ``vit_wrap`` and ``vit_noise_b3``
miss 8,128, and all of them miss 15,000, 16,255, 16,257 and 16,384. Searches
of up to 3,000 paths over 30 symbols find no path that every path from state 0
misses by more than 14,304, so a start metric above that value may change no
output of the decoder. Such a value can be seen only in the path metrics,
which the decoder's ports do not show.

Formal proofs
-------------

``make formal`` runs one SymbiYosys job for each ``.sby`` file in ``formal/``,
with Yices as the solver, or Bitwuzla where the job names it. A job passes
only when it ends with PASS within the time-out of ``formal/formal.mk``. A job
split into tasks passes only when every task passes. Every task runs on its
own, ``JOBS`` at a time, and gets the whole time-out from its own start. The
longest jobs (mz_nlms_divisor, mz_rx_schedule and mz_tcs_pm_spread) start
first. The time given for a job with tasks is the sum over its tasks. Each proof top starts in reset and leaves
every input free that no assumption names. The proof front end reads
immediate assertions and clocked ``assert property`` of one expression, so the
properties are written in that form in ``formal/``. The same properties run in
the simulator as concurrent assertions, either by binding the property module
itself or through a checker of their own in ``rtl/checkers/``.

================== ================================================ ================ ========
Job                What it proves                                   Kind and depth   Time
================== ================================================ ================ ========
mz_ec_schedule     Echo canceller frame schedule at ``LANES`` 2:    k-induction, 56  15 s
                   RAM reads and write-back, delta loads and uses,
                   reduction, rounding and estimate slots
mz_nlms_divisor    Step control power bound and divisor floor       k-induction, 56  589 s
mz_nlms_step       Step control gain hold and load slots            k-induction, 28  39 s
mz_nlms_update     Step control update condition                    k-induction, 56  5 s
mz_rx_schedule     Receive schedule of the pair: z(n) only in slot  k-induction, 56  316 s
                   38 and once a frame, the decision and error
                   pulses only in slot 40 and once a frame, after
                   z(n), xf only in slot 31, equalizer writes only
                   in slots 0 to 10, feedback writes only in slots
                   0 to 7 and only after a decision in the frame
                   before, the feedback step loaded in slot 41,
                   the feedback sum rounded in slots 8 to 35, and
                   the equalizer's error always that of the last
                   decision slot (zero without a decision)
mz_tcs_pm_compare  The add-compare-select keeps, for every state,   k-induction, 4   7 s
                   the candidate that is smaller as an unwrapped
                   number, and the first level of the best-state
                   search keeps the smaller state, for every pair
                   of 17-bit metrics whose unwrapped values differ
                   by less than 2^16
mz_tcs_pm_spread   No two path metrics of the trellis decoder       k-induction, 2,  562 s
                   differ by more than 5B = 40640, for any input    8 tasks
                   of the decoder, and no branch metric exceeds B
================== ================================================ ================ ========

The times are those of one ``make formal JOBS=2`` run on a loaded machine.
The proof top of
mz_rx_schedule holds the frame timer, the receive unit and the whole decision
unit (``mz_tcs``), joined as in the pair, and no module is black-boxed. z(n)
reaches the slicer with the value the receive unit forms, and the marker, the
trellis decoder's take and the feedback sum come from the decision unit
itself. The control unit's configuration, the converter samples, the echo
estimate, the transmit symbols, the coefficient requests and the payload
ready are free inputs.
In mz_tcs_pm_compare the metrics of the add-compare-select are any values the
registers can hold, and the branch metrics are free.

mz_tcs_pm_spread takes the whole trellis decoder (``mz_tcs_viterbi``) at the
design's widths, with free symbols, rates, slots and clears. The spread of
the receiver specification (section Trellis decoder) is not inductive by
itself, so the proof carries a bound for each ordered pair of states.
PM(a) - PM(b), taken modulo 2^17 as a signed number, must not exceed
W(a, b) B, with the table W computed in the property module. The bounds
start from the metrics of DATA symbol 0 (0 for state 0 and 2 for the others,
in units of B). One symbol turns the bound of a pair into one more than the
smallest bound between a predecessor of a and the worst predecessor of b,
because a branch into a costs at most B and the branch kept by b costs
nothing. W(a, b) is the largest of these bounds over the first five symbols,
after which they repeat. W never exceeds 5, and 5B + B is below 2^16, so the
modular comparison of mz_tcs_pm_compare is exact under it. The pair bounds
hold at DATA symbol 0 and carry over every symbol, clear and reset, so the
proof closes in one step. It is split into eight tasks of 15 state pairs each. Every task
assumes that all pairs held in the cycle before and proves its own pairs in
this cycle, so the tasks together cover every pair. The branch metric bound
(at most B = 8128) is proved in each task from the branch unit's registers.

The same spread bound is asserted in the decoder's checker in every test
that runs the decoder, together with the tighter bound of 4B from the fifth
symbol after DATA symbol 0 on. The tighter bound is checked in simulation
only.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL under ``build/mutants`` and runs the row's test against the copy.
These are deliberate test bugs, never applied to the product. A row is killed
when its test fails, including by the cycle watchdog. A build error or a
wall-clock time-out is not a kill.

The first 30 rows were drawn with ``shuf`` by ``mz_mutants.py draw`` from the RTL
of each unit whose tests pass, and the script picks each fault from its fixed
list of operators. Half of the rows are in control logic. The table only
grows, and a row leaves it only if it does not build or its line is gone. The
last eight rows (m023 to m030) were drawn with seed 30 once the decision,
receive and control units passed their top-level tests, as follows:

============ ================================================ ==================
Unit         Draw                                             Rows
============ ================================================ ==================
Decision     ``--unit tcs --count 2``, control and data       m023 to m026
Receive      ``--unit rx --count 1``, control and data,       m027, m028
             ``--exclude rtl/rx/mz_rx_front.sv``
Control      ``--unit ctl --count 1``, control and data       m029, m030
============ ================================================ ==================

The receiver front end is left out because m021 and m022 already sample it.
A draw gives all its rows one test, so the test of each of these rows was
chosen from its line before the table was committed, as a passing top-level
test that reaches the line.

Rows m031 and m032 were not drawn. They are one-line faults found outside
the draw that passed every test of ``make ci``, and each names the test
written to catch it:

====== ============================================ ===========================
Row    Fault                                        Test that kills it
====== ============================================ ===========================
m031   Feedback step register loaded in every       ``rx_dfe_mu_commit``
       cycle but the one after the decision, so
       the update of frame n + 1 takes the mu_b of
       frame n + 1
m032   Growth average loaded outside data mode      ``mon_growth_hold``
       and held in a data frame without a growth,
       so it falls to zero after data mode ends
       and a new run can start from the old value
====== ============================================ ===========================

Because they were picked for having passed, these two rows are kept out of
any reading of the table as a sample of the design's faults.

A mutant that survives its test either gets a test that kills it or is proved
equivalent. Six rows first named a test that could not reach their line or
missed the fault, and now name the test that kills them:

====== ====================================== ================================
Row    Fault                                  Test that kills it
====== ====================================== ================================
m004   Training sequence tap                  ``tx_training_export``
m007   DAC discard count                      ``dac_underflow_align``
m020   Reciprocal rounding                    ``ec_erle_short``, which compares
                                              g with the model every frame
m023   Feedback sum valid held low            ``rx_snapshot_loops``
m025   Deframer frame end set in every state  ``rx_export_search``
m028   Rounding half of z(n) one LSB high     ``rx_ffe_rounding``
====== ====================================== ================================

m025 survived ``rx_decision_echo`` and ``tx_training_export``. The first never
enters DFE_EXPORT. In the second the mutated deframer gives a bad-frame event
for every bit it takes, but the decision scoreboard reports extra pulses only
when the model gives one of the same kind (see the known issues).
``rx_export_search`` reads ``CNT_EXPORT_BAD`` against the model and fails on
any export event left unmatched. m028 changes z(n) only when the equalizer sum
lies exactly one LSB below the rounding half, which random residuals reach
about once in 2^21 sums. ``rx_ffe_rounding`` builds that sum on purpose.
``rx_decision_echo`` killed m023 until the feedback equalizer came to hold its
update until the equalizer has started. That test never starts the
equalizer, so its feedback taps stay at zero and the sum's valid flag no
longer shows. ``rx_snapshot_loops`` starts the equalizer in FAR_TRAIN.

Rows proved equivalent are listed in ``dv/mutants/equivalent.tsv`` with their
proofs in ``dv/mutants/proofs``, and ``make mutant-proofs`` runs these proofs
alone. Each proof is a SymbiYosys miter of the unchanged unit and a renamed
copy with the row applied, given identical inputs and, where the unit takes
the frame, one frame timer. The RAM is a free read word shared by both
copies, and the miter asserts that both copies drive the same RAM ports.
Where a mutated register feeds only a field of a unit-to-unit interface, the
block that reads that field is placed in the miter and its outputs are
compared, so no comparison is masked. The runner counts a listed row as
passed only when its proof ends with PASS. At most two rows may be waived in
``dv/mutants/waivers.tsv``, each with a reason. No row is waived.

========== ============================ =========================================
Miter      Rows                         Compared
========== ============================ =========================================
Echo       m013, m017                   Every output, and the register block that
canceller                               loads the update count
Receiver   m021, m022                   The residual port but its residual field,
front end                               and the step control that reads that field
Traceback  m024                         Every output
Monitor    m029                         Every monitor
========== ============================ =========================================

m022 changes a lint tie-off that drives no logic. m024 lets the traceback
state step while the traceback is idle, and every start loads it again. m029
resets dg to -1 in place of 0, whose square is 1 and falls below the Q2.30
scaling.

A miter that cannot fail would prove every row. ``make mutant-proofs``
therefore also applies each fault of ``dv/mutants/planted.tsv``, which changes
the function, to the unit of one miter, and counts it only when the proof
ends with a counterexample:

=================== ============================================ ================
Miter               Planted fault                                Counterexample
=================== ============================================ ================
Receiver front end  Echo estimate added in place of subtracted   Step 49
Traceback           Code bit taken from state bit 0              Step 127
Monitor             Energy-detect power taken from dg            Step 45
=================== ============================================ ================

The receiver front end's counterexample shows the step control's outputs
apart while the compared port fields agree, so the comparison through the
step control is live. Run by hand with the same script, that check took
502 s of wall-clock time and 193 s of processor time on a loaded machine.
Under a heavier load the runner stopped it at its 900 s limit and counted it
as failed. The traceback and monitor checks took 279 s and 309 s of
wall-clock time, run by hand side by side. The echo canceller's miter failed
the same check when it was run by hand, but that planted fault is not
recorded.

One run of ``make ci`` on a clean checkout of the present design, through
``.ci/run``, ran all 32 rows with the runner's proof limit of 3,600 s. The
runner reports 32 passed and 0 failed.

================================================ ===========================
Result                                           Rows
================================================ ===========================
Killed by the row's test                         26
Proved equivalent                                6 (m013, m017, m021, m022,
                                                 m024, m029)
Survived or waived                               0
================================================ ===========================

The proofs of the echo canceller's miter (m013, m017) need about 670 s of
wall-clock time on a loaded machine. An earlier run with a limit of 900 s
stopped both while other jobs held the machine, and a later run with
1,800 s stopped m017 at a load average of 20 to 45, which is why the limit
is now 3,600 s, as for the formal proofs.

``make mutants`` starts the proofs first, because they take longest, then the
baseline runs of the rows' tests on the unchanged RTL. Each row starts as soon
as its test has passed unchanged. The baseline runs keep their compiled images
in ``build/mutants/cache``, apart from those of ``make test``, which clears its
own when it starts. In ``make ci`` the proof limit counts from the proof's
start in its slot, not from the time it was queued.

Coverage
--------

``make coverage`` builds the testbenches in Verilator with line, branch and
user coverage, runs the tests of ``dv/tests/coverage.list``, merges the data
of every run and writes ``build/coverage/report.txt``. The report gives the
figures, the hits of every cover point with the runs that reached it, and
every missed line and branch. The testbenches are built and run side by side.
``make coverage-top``, ``make coverage-ec``, ``make coverage-viterbi`` and
``make coverage-b2b`` run one testbench's share without the checks.
``make ci`` runs ``coverage`` beside ``test`` (section Continuous
integration).

The design is every file under ``rtl/``. A line or branch point counts once
per place in the source and is hit when any instance of its module hits it,
so the four pairs share one figure. Points named in
``dv/mz_coverage_exclusions.tsv`` are left out, each with its reason in the
same row. Only whole files are excluded at present: the checkers, which hold
the assertions and the cover points, and the models of the PDK macros.

The targets are 90 % of the lines and 90 % of the branches, and every cover
point hit at least once. The target fails when:

- a run fails, unless it is a known failure (section Known failures), or
  leaves no data
- the line or the branch figure is under 90 %
- a cover point is never hit and is not listed in
  ``dv/tests/known_uncovered.list`` with its reason
- an exclusion matches no point, or a listed cover point does not exist

A listed cover point that is hit is reported, so that it can leave the list.
The list works as the known failures do, and each of its points is also a
known issue. Coverage runs are given a Verilator error limit far above the
testbench's own, so that a failed run ends with its failure line as in the
simulator, and a run that prints any error fails.

Test set
~~~~~~~~

Coverage runs the unit testbenches, most of the top-level tests and one
back-to-back test once. ``tx_pam_all`` and ``rx_decision_echo`` run 1,000
symbols per rate and 1,000 DATA symbols (``+SYMBOLS=1000``) in place of
2,500 and 3,000, because their full runs took close to the time limit with
coverage on a loaded machine.
Each left-out run either repeats the logic of a shorter one or needs what
the CI budget of about half an hour cannot give.

================= ========================================================= ===========================================
Testbench         Tests                                                     Left out, and why
================= ========================================================= ===========================================
Top level         The first seed of every other test, and                   ``ec_erle_short``, ``ec_leak_edges`` and
                  ``tx_training_export`` with seeds 2 and 5                 ``ec_silent_p_zero`` took 880 s of the
                                                                            measured runs and added no line, branch or
                                                                            cover point to the rest of the set.
                                                                            ``ec_erle_medium``, ``ec_erle_long``,
                                                                            ``ec_erle_short_clipping`` and
                                                                            ``tx_long_jitter`` run the same logic for
                                                                            30,000 to 40,000 symbols.
                                                                            ``tx_training_export`` with seed 1 repeats
                                                                            seeds 2 and 5.
Echo canceller    The first seed of every test but ``ec_random_lanes4``     ``ec_random_lanes4`` needs a second build at
                                                                            ``LANES`` 4
Viterbi decoder   The first seed of every test
Back to back      ``b2b_startup``, which alone reaches the export           The other back-to-back tests run the same
                  handshake, SWITCHOVER and DATA through the sequencer      logic for longer, and each run takes about
                                                                            16 minutes of processor time in Verilator
                                                                            with coverage
================= ========================================================= ===========================================

The figures below were measured by the coverage step of ``make ci``,
run through ``.ci/run`` on eight cores beside the other long steps, as CI
runs it. The builds and runs wait for their slots in the shared pool, so
each row shows the time from the first run's start to the last run's end,
not the processor time it used. The builds are not timed one by one. The
whole step took 925 s.

================= ========================== ===============
Testbench         Runs                       Run time
================= ========================== ===============
Top level         37, all passed             641 s
Echo canceller    4, all passed              413 s
Viterbi decoder   6, all passed              206 s
Back to back      1, passed                  409 s
================= ========================== ===============

With ``b2b_startup`` in the set every cover point of the test plan is hit.

Results
~~~~~~~

====================== ===================================== ======== =================
Figure                 Result                                Target   Measured by
====================== ===================================== ======== =================
Lines of the RTL       98.2 % (1,147 of 1,168)               90 %     ``make coverage``
Branches of the RTL    99.0 % (1,037 of 1,048)               90 %     ``make coverage``
Cover points           103 of 103 hit                        all hit  ``make coverage``
====================== ===================================== ======== =================

Counted per instance, as ``verilator_coverage`` counts, the figures are
95.5 % of lines and 96.0 % of branches. The exclusions remove 14 points.
The missed lines and branches lie mostly in the export receiver and the
sequencer's export states, which need a far end, and in the saturation arms
of the receiver, the equalizers and the timing loop. The report lists each
of them.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in bound modules of
``rtl/checkers/`` (``mz_*_cover.sv``), so Verilator counts them as user
coverage and the simulator compiles them with the other checkers. A point is
named by its bound instance and its label. Points of a module that has
several instances (the four pairs) are hit when any instance hits them.
The checkers hold further points of their own (``apb_checker``,
``ctl_checker``, ``seq_checker``, ``regs_checker``), which ``make coverage``
counts in the same way and the table leaves out.

========================================= =================================================================== =============================================================================
Point                                     What it is                                                          Reached by
========================================= =================================================================== =============================================================================
``seq_cover.c_state_idle``                A pair in IDLE                                                      ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 23 more
``seq_cover.c_state_silence``             A pair in SILENCE                                                   ``los_ref_move``, ``seq_erle``, ``seq_silence`` and 1 more
``seq_cover.c_state_echo_train``          A pair in ECHO_TRAIN                                                ``ec_counters``, ``ec_window``, ``rx_decision_echo`` and 6 more
``seq_cover.c_state_far_train``           A pair in FAR_TRAIN                                                 ``los_ref_move``, ``pll_ref_failover``, ``rx_snapshot_loops`` and 3 more
``seq_cover.c_state_duplex_train``        A pair in DUPLEX_TRAIN                                              ``rx_commit_index``, ``rx_decision_echo``, ``rx_snapshot_loops`` and 1 more
``seq_cover.c_state_dfe_export``          A pair in DFE_EXPORT                                                ``seq_fail``, ``tx_training_export``
``seq_cover.c_state_switchover``          A pair in SWITCHOVER                                                ``seq_fail``, ``tx_training_export``
``seq_cover.c_state_data``                A pair in DATA                                                      ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 15 more
``seq_cover.c_state_fail``                A pair in FAIL                                                      ``pll_ref_failover``, ``seq_erle``, ``seq_fail``, ``seq_silence``
``seq_cover.c_idle_silence``              The sequencer moves from IDLE to SILENCE                            ``seq_erle``, ``seq_silence``, ``seq_slave_onset``
``seq_cover.c_silence_echo_train``        The sequencer moves from SILENCE to ECHO_TRAIN                      ``seq_erle``, ``seq_silence``
``seq_cover.c_silence_far_train``         The sequencer moves from SILENCE to FAR_TRAIN                       ``los_ref_move``, ``seq_slave_onset``
``seq_cover.c_silence_fail``              The sequencer moves from SILENCE to FAIL                            ``seq_silence``
``seq_cover.c_echo_train_far_train``      The sequencer moves from ECHO_TRAIN to FAR_TRAIN                    ``seq_erle``, ``seq_silence``, ``seq_slave_onset``
``seq_cover.c_echo_train_duplex_train``   The sequencer moves from ECHO_TRAIN to DUPLEX_TRAIN                 ``seq_erle``
``seq_cover.c_echo_train_fail``           The sequencer moves from ECHO_TRAIN to FAIL                         ``seq_erle``, ``seq_fail``
``seq_cover.c_far_train_echo_train``      The sequencer moves from FAR_TRAIN to ECHO_TRAIN                    ``seq_erle``, ``seq_slave_onset``
``seq_cover.c_far_train_duplex_train``    The sequencer moves from FAR_TRAIN to DUPLEX_TRAIN                  ``b2b_startup``
``seq_cover.c_duplex_train_dfe_export``   The sequencer moves from DUPLEX_TRAIN to DFE_EXPORT                 ``seq_fail``
``seq_cover.c_duplex_train_fail``         The sequencer moves from DUPLEX_TRAIN to FAIL                       ``seq_fail``
``seq_cover.c_dfe_export_switchover``     The sequencer moves from DFE_EXPORT to SWITCHOVER                   ``b2b_startup``
``seq_cover.c_dfe_export_fail``           The sequencer moves from DFE_EXPORT to FAIL                         ``seq_fail``
``seq_cover.c_switchover_data``           The sequencer moves from SWITCHOVER to DATA                         ``b2b_startup``
``seq_cover.c_switchover_fail``           The sequencer moves from SWITCHOVER to FAIL                         ``seq_fail``
``seq_cover.c_export_timeout_condition``  Export condition met at the boundary of the export timeout          ``seq_export_timeout``
``seq_cover.c_data_silence``              The sequencer moves from DATA to SILENCE                            ``los_ref_move``
``seq_cover.c_fail_reset``                A pair leaves FAIL through a pair reset                             ``seq_fail``, ``seq_silence``
``seq_cover.c_fail_manual``               A pair leaves FAIL through a manual state                           ``pll_ref_failover``, ``seq_fail``
``seq_cover.c_slave_sequence``            A sequencer move on a slave chip                                    ``los_ref_move``, ``seq_slave_onset``
``seq_cover.c_master_stopped_quiet_kept`` Stopped master in SILENCE, quiet flag kept over a short count       ``seq_silence_stop``
``ctl_cover.c_tx_rate_3``                 Transmit DATA at 3 bits per symbol                                  ``adc_fifo_errors``, ``apb_regs``, ``dac_underflow_align`` and 10 more
``ctl_cover.c_rx_rate_3``                 Receive data mode at 3 bits per symbol                              ``adc_fifo_errors``, ``coef_resets``, ``dac_underflow_align`` and 12 more
``ctl_cover.c_tx_rate_4``                 Transmit DATA at 4 bits per symbol                                  ``apb_regs``, ``dac_underflow_align``, ``fifo_rate_offset`` and 10 more
``ctl_cover.c_rx_rate_4``                 Receive data mode at 4 bits per symbol                              ``dac_underflow_align``, ``fifo_rate_offset``, ``los_ref_move`` and 10 more
``ctl_cover.c_tx_rate_5``                 Transmit DATA at 5 bits per symbol                                  ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 8 more
``ctl_cover.c_rx_rate_5``                 Receive data mode at 5 bits per symbol                              ``adc_fifo_errors``, ``apb_regs``, ``dac_underflow_align`` and 12 more
``ctl_cover.c_tx_rate_6``                 Transmit DATA at 6 bits per symbol                                  ``dac_underflow_align``, ``fifo_rate_offset``, ``los_ref_move`` and 11 more
``ctl_cover.c_rx_rate_6``                 Receive data mode at 6 bits per symbol                              ``dac_underflow_align``, ``los_ref_move``, ``pll_ref_failover`` and 8 more
``ctl_cover.c_irq_adc_over``              ``IRQ_STATUS.ADC_OVER`` raised                                      ``adc_fifo_errors``, ``conv_flag_edges``, ``fifo_rate_offset``
``ctl_cover.c_irq_adc_under``             ``IRQ_STATUS.ADC_UNDER`` raised                                     ``adc_fifo_errors``, ``conv_flag_edges``
``ctl_cover.c_irq_dac_under``             ``IRQ_STATUS.DAC_UNDER`` raised                                     ``conv_flag_edges``, ``dac_fifo_full``, ``dac_underflow_align`` and 1 more
``ctl_cover.c_irq_tx_underrun``           ``IRQ_STATUS.TX_UNDERRUN`` raised                                   ``tx_underrun``
``ctl_cover.c_irq_rx_overrun``            ``IRQ_STATUS.RX_OVERRUN`` raised                                    ``rx_payload_backpressure``
``ctl_cover.c_irq_fail``                  ``IRQ_STATUS.FAIL`` raised                                          ``seq_erle``, ``seq_fail``, ``seq_silence``
``ctl_cover.c_irq_signal_lost``           ``IRQ_STATUS.SIGNAL_LOST`` raised                                   ``los_ref_move``
``ctl_cover.c_irq_state_change``          ``IRQ_STATUS.STATE_CHANGE`` raised                                  ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 22 more
``ctl_cover.c_irq_saturation``            ``IRQ_STATUS.SATURATION`` raised                                    ``ec_saturation_irq``
``ctl_cover.c_irq_out``                   ``irq_o`` asserted                                                  ``adc_fifo_errors``, ``dac_underflow_align``, ``fifo_rate_offset`` and 5 more
``ctl_cover.c_reset_in_last_slot``        ``PAIR_CMD.RESET`` written in slot 47                               ``coef_resets``, ``pll_ref_failover``, ``ref_move_order`` and 3 more
``ctl_cover.c_commit_with_reset``         ``COMMIT`` written to a pair in reset                               ``reset_commands``
``ctl_cover.c_commit_at_index``           ``COMMIT_AT_INDEX`` written in DATA                                 ``apb_regs``, ``rx_commit_index``
``ctl_cover.c_register_error``            A register access completes with PSLVERR                            ``apb_regs``, ``seq_regs``
``ctl_cover.c_access_in_reset``           A coefficient access refused in a pair reset                        ``coef_resets``, ``ec_window``, ``reset_mid_traffic``
``ctl_cover.c_access_after_reset``        A coefficient access accepted in the first cycle after a pair reset ``coef_resets``, ``reset_mid_traffic``
``ctl_cover.c_access_waits``              A coefficient access waits for its slot                             ``coef_resets``, ``ec_window``, ``rx_snapshot_loops`` and 1 more
``snapshot_cover.c_requested``            ``SNAP_REQ`` taken                                                  ``rx_snapshot_loops``, ``snap_reads``
``snapshot_cover.c_request_in_boundary``  ``SNAP_REQ`` taken in slot 47                                       ``rx_snapshot_loops``, ``snap_reads``
``snapshot_cover.c_in_force``             A snapshot comes in force                                           ``rx_snapshot_loops``, ``snap_reads``
``snapshot_cover.c_release_requested``    ``SNAP_RELEASE`` taken while in force                               ``rx_snapshot_loops``, ``snap_reads``
``snapshot_cover.c_released``             A snapshot is released                                              ``rx_snapshot_loops``, ``snap_reads``
``snapshot_cover.c_request_with_release`` ``SNAP_REQ`` and ``SNAP_RELEASE`` in one write                      ``snap_reads``
``snapshot_cover.c_request_in_force``     ``SNAP_REQ`` while a snapshot is in force                           ``snap_reads``
``snapshot_cover.c_reset_in_force``       A pair reset while a snapshot is in force                           ``snap_reads``
``snapshot_cover.c_reset_with_request``   A pair reset while a request waits for the boundary                 ``snap_reads``
``dac_fifo_cover.c_full``                 DAC FIFO full                                                       ``dac_fifo_full``
``dac_fifo_cover.c_empty``                DAC FIFO empty after its start                                      ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 23 more
``adc_fifo_cover.c_full``                 ADC FIFO full                                                       ``adc_fifo_errors``, ``fifo_rate_offset``
``adc_fifo_cover.c_empty``                ADC FIFO empty after its start                                      ``adc_fifo_errors``
``rx_fifo_cover.c_full``                  Receive payload FIFO full                                           ``rx_payload_backpressure``
``rx_fifo_cover.c_empty``                 Receive payload FIFO empty after its start                          ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 23 more
``ec_cover.c_estimate_top``               Echo estimate saturated at the top rail                             ``ec_apb_every_slot``, ``ec_random``, ``ec_reset_clearing`` and 1 more
``ec_cover.c_estimate_bottom``            Echo estimate saturated at the bottom rail                          ``ec_apb_every_slot``, ``ec_random``, ``ec_reset_clearing`` and 1 more
``ec_cover.c_lane_sum_saturated``         A lane accumulator saturates                                        ``ec_saturation``, ``ec_saturation_irq``
``ec_cover.c_coef_saturated``             A coefficient update saturates                                      ``ec_apb_every_slot``, ``ec_random``, ``ec_saturation`` and 1 more
``ec_cover.c_reset_overtakes_access``     A pair reset overtakes an echo window access that waits for its row ``ec_apb_every_slot``, ``ec_random``, ``ec_reset_clearing``
``ec_cover.c_access_refused_in_reset``    An echo window access refused in a pair reset                       ``ec_apb_every_slot``, ``ec_random``, ``ec_reset_clearing`` and 1 more
``precoder_cover.c_wrap_down``            Precoder sum above +1.0, wrapped down                               ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 11 more
``precoder_cover.c_wrap_up``              Precoder sum below -1.0, wrapped up                                 ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 12 more
``precoder_cover.c_plus_one``             Precoder sum exactly +1.0, which becomes -1.0                       ``coef_resets``, ``dac_underflow_align``, ``tx_modulo_boundary`` and 1 more
``precoder_cover.c_minus_one``            Precoder sum exactly -1.0                                           ``reset_mid_traffic``, ``tx_modulo_boundary``, ``tx_pam_all`` and 1 more
``acs_cover.c_tied_select``               Two candidates of an add-compare-select tie                         ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 19 more
``acs_cover.c_metric_wrap``               The path metrics wrap past 2^17                                     ``apb_regs``, ``fifo_rate_offset``, ``los_ref_move`` and 13 more
``best_cover.c_tied_best``                Two states tie for the best metric                                  ``adc_fifo_errors``, ``apb_regs``, ``coef_resets`` and 19 more
========================================= =================================================================== =============================================================================

The older cover points of the checkers (``apb_checker``, ``ctl_checker`` and
``seq_checker``) are counted in the same way and listed in the report.

Continuous integration
----------------------

``make ci`` runs the checks of every landing, and ``.ci/run`` installs what
they need and runs it in CI. ``lint`` and ``selftest`` run first, one after
the other, and a failure of either ends the run. ``mutants``, ``formal``,
``test``, ``coverage`` and ``elab`` then start together. Each simulator run,
Verilator build and run, proof task and synthesis lint of these steps waits
for one of ``JOBS`` slots (``dv/mz_slot.sh``) before it starts, so that no
more than ``JOBS`` of them run at once, and a run's time limit starts only
when it has its slot. Within each step the longest work starts first: the
mutant proofs, the back-to-back testbench, and the proofs mz_nlms_divisor,
mz_rx_schedule and mz_tcs_pm_spread. The output of every step is printed as
it comes, with the step's name in brackets, and kept in
``build/ci/STEP.log``. Outside ``make ci`` no slots are used, so a single
step such as ``make test JOBS=2`` runs as before.

At the end ``make ci`` prints a line for each step with its wall-clock time
and its count, then the total as ``ci: N passed, N failed``, and fails if any
step failed. A step that exits with an error counts as failed even if its
count shows no failure, and a step that leaves no count line counts as one
failure. ``lint`` and ``elab`` have no count of their own and count as one
check each.

Run time
~~~~~~~~

The requirements aim at about half an hour for ``make ci`` on 8 cores, and
CI stops a run after 2 hours. Before the steps ran side by side, the last
runs of ``.ci/run`` took 58 to 66 minutes on 8 cores, the sum of the steps.
The times below come from a run of ``make ci`` on 8 cores with the steps one
after another, stopped during ``test`` because other jobs loaded the machine
to a load average of 30 to 110, from single runs and steps timed on the same
loaded machine, and from the earlier runs given in the sections above.
Processor times were taken with ``/usr/bin/time`` and do not depend on the
load as much as wall-clock times do.

These are the wall-clock times of the steps and their longest runs:

=============================== ================ ============================================ ==============================
Step                            Wall-clock time  Longest runs                                 Measured by
=============================== ================ ============================================ ==============================
``lint``                        22 s             Verilator on the full build, 17 s            ``make ci``, 8 cores
``selftest``                    6 s                                                           ``make ci``, 8 cores
``test``, top level             8 min 29 s for   ``tx_long_jitter`` 180 s and 167 s (random   ``make ci``, 8 cores
                                122 runs         start), ``ec_erle_short`` 115 s,
                                                 ``ec_erle_short_clipping`` 105 s,
                                                 ``ec_erle_medium`` 104 s
``test``, back to back          not finished     The first eight runs, started together,      ``make ci``, 8 cores
                                                 all reached the 600 s limit
``test``, back to back,         953 s            ``b2b_data_short`` 953 s (308 s of           ``make test-b2b JOBS=2``
``b2b_data_short`` and                           processor time, a known failure),
``b2b_startup``                                  ``b2b_startup`` 611 s (185 s)
``test``, units                 4 s to 9 s a run ``ec_random`` 9 s (4 s of processor time)    ``make test-ec JOBS=1``
``coverage``                    24 min (1,437 s) Top-level build 382 s, its 27 runs 914 s,    ``make coverage JOBS=2``
                                                 ``tx_pam_all`` 334 s,
                                                 ``rx_decision_echo`` 305 s
``elab``                        10 s to 22 s     Both builds together                         ``make elab JOBS=2``
``formal``                      1,248 s          mz_nlms_divisor 1,085 s, mz_rx_schedule      ``make formal JOBS=2``
                                                 759 s, mz_tcs_pm_spread 602 s over its 8
                                                 tasks (the longest 158 s)
``mutants``, the 5 rows of the  1,473 s          Proofs of m013 and m017, about 450 s of      ``make mutants JOBS=1``
echo canceller                                   processor time each                          ``MUTANT_ARGS="--unit ec"``
=============================== ================ ============================================ ==============================

The ``make ci`` figures are from the run that was stopped, with
``JOBS=8``. ``make coverage`` and ``make formal`` were timed whole with
their processor time on the loaded machine (1,497 s and 1,409 s), and gave
their results of the sections above again (96.8 % of lines and of branches
and 84 of 96 cover points, 7 proofs passed). ``make mutants`` was timed for
the echo canceller's rows alone (930 s of processor time, 5 passed). The
other mutant proofs are timed in section Mutants. Single top-level runs, timed again with their
processor time (``tx_underrun``, ``seq_erle``, ``rx_decision_echo`` and
``ec_erle_long``, 6 runs), used 94 % of the wall-clock time that the stopped
run gave them. The two back-to-back runs used 13.6 ms (``b2b_startup``) and
15.5 ms (``b2b_data_short``) of processor time per frame, against about 8 ms
in the earlier whole run of ``b2b_data_short`` (160 s), so the processor
time itself grows on a loaded machine.

The run time of ``make ci`` with the steps side by side is close to the
summed processor time of its runs divided by the number of cores, as long
as no single run is longer than that. The sum is estimated from the figures
above as follows:

========================== =============== ===================================================
Step                       Processor time  Basis
========================== =============== ===================================================
``lint``, ``selftest``,    1 min           Wall-clock times above
``elab``
``test``, top level        62 min          94 % of the 3,949 s summed over the 122 runs
``test``, back to back     49 to 83 min    About 366,000 frames over the 22 runs, at 8 ms
                                           to 13.6 ms a frame
``test``, units            4 min           About 60 runs of 4 s
``coverage``               25 min          Measured, 1,497 s
``formal``                 24 min          Measured, 1,409 s
``mutants``                52 min          1,914 s for the six proofs, 458 s for the
                                           baseline runs and at most 720 s for the 24 runs
Total                      217 to 251 min
========================== =============== ===================================================

On 8 cores this gives 27 to 31 minutes, plus the last runs that end alone.
The longest single runs, mz_nlms_divisor (589 s to 1,085 s on a loaded
machine), the mutant proofs and the back-to-back runs, start first, so the
run should end within about 35 minutes. On 2 cores it gives 109 to 126
minutes, close to or above the 2-hour limit of CI, so ``make ci`` is not yet
safely inside that limit on a 2-core machine (known issues).

``.ci/run`` on a clean clone, with the steps side by side and ``JOBS=8`` on
an 8-core machine with no other load, took 2,480 s (41 minutes) and passed.
The steps took, side by side: ``lint`` 28 s and ``selftest`` 6 s before the
others, then ``mutants`` 1,866 s, ``formal`` 1,079 s, ``test`` 2,442 s,
``coverage`` 2,402 s and ``elab`` 947 s (synthesis lint waits for a slot).
That is above the estimate, because the back-to-back runs and the Verilator
build of the coverage step end last.

Release runs
~~~~~~~~~~~~

``make link`` runs the tests of ``dv/b2b/link.list`` in the back-to-back
testbench, once each from a random start state, with ``LINK_TIMEOUT``
(21,600 s) as the limit of each run, and prints the same count as
``make test``. Known failures are counted as in ``make test``. It runs
``b2b_uc1`` (use case 1 with ``+FULL`` and ``+NEXT``), the three data tests,
``b2b_startup`` and the three full-duplex tests at the lengths given in
section Lengths. A data or startup run is about 150,000 frames, against
14,000 to 21,000 in ``make test``, so one run takes about 20 to 40 minutes
of one core and the whole target a few hours.

``make link`` has not been run in full. Its ``b2b_data_short`` run was
started alone (``make test-link`` with a limit of 1,500 s), printed the
segment lengths 16,384, 30,000, 32,768 and 32,768 and a cycle budget of
153,470 frames, moved the slave's pairs into ECHO_TRAIN at frame 16,501 and
reached frame 26,000 with no error, after which it was stopped.
