Receiver
========

The receiver of each pair turns the two ADC samples of every symbol into a
slicer input, a decision and an error, steers the sampling phase, and in
DATA decodes the trellis code into payload beats. The front end and the
equalizer form the receive unit (``mz_rx``), and the feedback equalizer,
slicers, Viterbi decoder and export-frame receiver form the decision unit
(``mz_tcs``). The trellis code, mapper, scramblers and export frame are
those of the transmitter in the datapath specification, whose rounding and saturation terms are used here.
Which loops run in which state is listed in the startup specification.

=================================== ================ ==========================================
Quantity                            Format           Note
=================================== ================ ==========================================
ADC sample s                        16 bits Q0.15
DC estimate D                       32 bits Q0.31
DC-free sample w                    16 bits Q0.15    saturating
Gain G                              16 bits unsigned Q3.13, range [0, 8)
Gained sample dg_p                  20 bits Q1.18    saturating
Residual r_p                        20 bits Q1.18    saturating
Equalizer coefficient f_j           24 bits Q5.18    range [-32, 32), saturating
Equalizer output z, slicer input y  20 bits Q4.15    saturating
Decision a                          20 bits Q4.15
Slicer error e                      16 bits Q0.15    saturating
Feedback coefficient b_k            24 bits Q2.21    range [-4, 4), saturating
Timing detector output m            16 bits Q2.13    saturating
Loop integrator I                   32 bits          LSB 2^-32 symbol, saturating
Loop phase Theta                    32 bits unsigned LSB 2^-32 symbol, wraps
Branch metric                       13 bits unsigned
Path metric                         17 bits unsigned wraps
=================================== ================ ==========================================

Front end
---------

Each drained sample s goes through DC removal, gain and echo subtraction.
Phase 1 comes first (drained in slot 8), then phase 0 (slot 20). Before the
ADC FIFO starts, s is zero and D holds.

.. math::

   w = \mathrm{sat}_{16}\left(s - ((D + 2^{15}) \gg 16)\right), \qquad
   D \leftarrow D + \left(((s \ll 16) - D) \gg K_{DC}\right)

w uses D before the update. K_DC is ``RX_DC.DC_SHIFT`` (8 to 24), and D is
zero after reset. Both phases update the same estimate.

.. math::

   dg_p = \mathrm{sat}_{20}\left((w\, G + 2^9) \gg 10\right), \qquad
   r_p(n) = \mathrm{sat}_{20}\left(dg_p(n) - \mathrm{echo}_p(n)\right)

G is ``RX_GAIN``. The gain scales the echo that the canceller has learned,
which is why the register can be written only in IDLE, SILENCE and FAIL. echo_p(n) is the estimate of the
echo canceller specification, and r_p is residual_p.

Equalizer
---------

The feed-forward equalizer has 32 taps at T/2 spacing. Its newest input is
residual_0(n), so its inputs are u_2i(n) = r_0(n - i) and
u_2i+1(n) = r_1(n - i) for i = 0 to 15:

.. math::

   z(n) = \mathrm{sat}_{20}\left(\left(\sum_{j=0}^{31} f_j(n)\, u_j(n) + 2^{20}\right) \gg 21\right)

Tap ``RX_FFE_CTRL.REF_TAP`` is the reference tap. It uses
``RX_FFE_REF.VALUE`` in place of its stored coefficient and is never
adapted, so that the equalizer cannot absorb the sampling phase and leave
the timing loop without a stable point.

The reference value also sets the scale of the receiver. You must set it so
that the cursor of z(n), its response to a transmit symbol of 1.0, is 1.0
while every other tap is zero. That value is 1 / (G p), where G is
``RX_GAIN`` and p is the peak of the shaped symbol response at the ADC for
the loop in use. The LMS moves a cursor that starts low towards 1 only over
several thousand symbols at the steps of the test loops, and the far end's
precoder needs the cursor at 1 when the feedback taps are exported (section
Decision unit in DATA).

Every other tap adapts by LMS on the slicer error. The update with e(n) is
written in slots 0 to 10 of frame n + 1, before z(n + 1) and the filtered
symbols of the echo canceller use the coefficients:

.. math::

   f_j(n+1) = \mathrm{sat}_{24}\left(f_j(n) - \left((e(n)\, u_j(n) + 2^{14+\mu_f}) \gg (15+\mu_f)\right)\right)

mu_f is ``RX_FFE_CTRL.MU_SHIFT`` (2 to 24). The update is written when the
state in frame n adapts the equalizer, the equalizer is started, symbol n is
not in a segment guard, and no snapshot of the equalizer is in force in
frame n + 1. The equalizer is started from the FAR_TRAIN symbol whose
segment count equals ``RX_FFE_CTRL.START`` until the pair enters IDLE,
SILENCE or FAIL, and ``SEQ_STATUS.FFE_ON`` shows that it is started. This
keeps it fixed until the timing loop has acquired. The
coefficients are zero after reset.

The update of tap j with e(n) is written in slot 3 + floor(j / 4) of frame
n + 1. It subtracts its step from the coefficient as it stands in that
slot. If you write the tap through the window in an earlier slot, your value
is kept and the step is applied to it. A window write in the same slot wins,
and the update of that tap is lost. The conditions are taken at fixed
points:

- the state, ``SEQ_STATUS.FFE_ON``, the segment guard and
  ``RX_FFE_CTRL.MU_SHIFT`` as they stand in slot 47 of frame n
- the equalizer snapshot as it stands in slot 0 of frame n + 1
- ``RX_FFE_CTRL.REF_TAP`` in the slot in which the tap is written

In a frame in which the decision unit gives no pulse in slot 40, e(n), y(n)
and a(n) are taken as zero.

The filter and the filtered symbols of the echo canceller read tap pair i
(taps 2i and 2i + 1) in slot 26 - i of frame n and use the same value for
both. If you write through the window in slots 11 to 25, z(n) and xf(n) see
the new value only for the pairs read after the write.

Timing recovery
---------------

A Mueller-Muller detector on the slicer input and the decision drives a
proportional-integral loop:

.. math::

   m(n) = \mathrm{sat}_{16}\left((a(n-1)\, y(n) - a(n)\, y(n-1) + 2^{16}) \gg 17\right)

.. math::

   I(n) = \mathrm{sat}_{32}\left(I(n-1) + m(n)\, 2^{K_I}\right), \qquad
   \Theta(n) = \left(\Theta(n-1) + m(n)\, 2^{K_P} + I(n)\right) \;\mathrm{mod}\; 2^{32}

K_P and K_I are ``RX_TIMING.KP`` and ``RX_TIMING.KI`` (0 to 16). The
integrator runs only on the timing reference pair, the pair shown on
``pll_ref_pair_o``, and only with ``RX_TIMING.I_EN`` set. On every other
pair I stays zero. ``pll_phase_o`` shows bits 31:16 of
Theta(n) from slot 45 of frame n. When the pulse's precursor is larger than
its postcursor, the samples are late, m is negative on average, and Theta
falls, which moves the sampling instant earlier.

The loop runs only while the far end transmits. It holds Theta and I in
ECHO_TRAIN and during segment guards, and clears both in IDLE, SILENCE and
FAIL and at reset.

The loop takes the state and the guard as they stand in slot 43 of frame n,
and ``I_EN`` and ``pll_ref_pair_o`` as they stand in slot 42. While the loop
runs with ``I_EN`` clear or on a pair that is not the reference, I(n) is
zero, so I returns to zero at the first running symbol after ``I_EN`` is
cleared or the reference moves away from the pair. While the loop holds, I
keeps its value whatever ``I_EN`` and the reference are. ``RX_PHASE`` and
``RX_TIMING_INT`` show Theta(n) and I(n) from slot 44.

The detector multiplies y(n) and a(n) in the slot in which they arrive
(slot 40), so the decision unit must drive them straight from flops.

Loop timing
~~~~~~~~~~~

A slave chip transmits and samples with the clock of its external PLL, which
follows the phase word of the reference pair (see the interface
specification, section Converter ports). Every pair samples at the PLL's
instant plus its own phase word. The reference pair's loop recovers the far
end's frequency, and the PLL carries it to every pair of the chip and to its
transmitter, so the master receives the slave at its own frequency. The slave
must track a frequency offset between the two ends' clocks of up to 100 ppm.

A pair that is not the reference keeps I at zero, rather than at its last
value, because I is added to Theta at every running symbol. A held I would
keep moving the pair's phase at a rate that the PLL already supplies, and
the pair would follow the offset twice. With I at zero such a pair's loop
is first order and follows the PLL's residual phase movement through Theta
alone. On a master chip only ``REF_PAIR`` runs its integrator. The slave
transmits at the master's frequency, so there the integrator only removes
the residual error of the slave's PLL.

A move of the reference changes no phase word in a step. Theta takes I as a
step at each symbol, so clearing I on the former reference and starting it
on the new one change only the rate of each Theta. The new reference starts
from the I that its loop last held, which is zero unless the pair was the
reference when its loop stopped running (for example ``REF_PAIR`` returning
after its ECHO_TRAIN). Once the PLL has locked, the reference's I settles
near zero, because the PLL, not I, holds the offset. The PLL takes the new
word from its present value and keeps its frequency across the move.

With a clock offset the PLL must lock within segment 2, because the slave's
ECHO_TRAIN raises the hold for all of segment 3 and the PLL then keeps the
frequency that it has reached. To keep the slave's drift over segment 3
below 1/16 symbol at 100 ppm for any lock phase, ``SEQ_SEG2`` must be at
least

.. math::

   \mathrm{SEQ\_GUARD} + 1024 \ln\left(\frac{38.55\, \mathrm{SEQ\_SEG3}}{4096}\right)

symbols, which is 3,484 at a ``SEQ_SEG3`` of 3,000 and a guard of 64, and
5,223 at the reset values, which meet it. The offset tests therefore run the
shortened startup with ``+SEG2=4096``. The figure 38.55 is the offset's 6.55 words per symbol plus the 32 that a lock
phase of half a symbol adds through the PLL's gain.

Note that a pair that becomes the reference as soon as its loop starts, such
as ``REF_PAIR`` returning at its first FAR_TRAIN boundary, drives the PLL
with its acquisition. The PLL then moves the whole chip, its other pairs and
its transmitter included, by the new pair's lock phase, at the PLL's rate.

Clock offset back to back
~~~~~~~~~~~~~~~~~~~~~~~~~

The back-to-back testbench runs both chips on one simulation clock and
models their clocks in the channel. Every event of the master chip in cycle
c takes place at c T_c, with T_c the nominal cycle of 1/48 symbol. An event
of the slave chip in cycle c takes place at

.. math::

   t(c) = \frac{c\, T_c}{1 + \rho} + \frac{T}{65536}\, \phi(c)

where rho is the slave's offset (``+PPM=100`` gives rho = 10^-4, the slave
fast) and phi is the PLL's phase in phase-word units. Each DAC sample of the
slave leaves at t(c) of its strobe's nominal cycle. Each ADC sample of slave
pair p is taken at t(c) plus the pair's own delay and its phase word, as on
the master.

The PLL is first order. In slot 46 of every frame it takes the word of the
pair on ``pll_ref_pair_o`` and, while ``pll_ref_hold_o`` is low, adds the
word's change since the last frame, wrapped into [-32768, 32768), to its
error E. Phi then advances by E 2^-10 per symbol, spread evenly over the
cycles of the next frame. While hold is high, E and so the frequency stay as
they are. When the reference changes or hold falls, the next change is taken
from the new word's present value, so neither the phase nor the frequency
steps. The one exception is the first time hold falls after it has been
high, when the slave's first reference becomes usable. E then starts at the
word minus half a symbol (32768), wrapped like a change, so that the PLL
moves the chip until the reference word sits near half a symbol. A loop
starts its word from zero, at the wrap, and the other pairs of the chip lock
within half a symbol of the reference, so without this the words of a slave
settle around the wrap, where each crossing moves a pair's samples by a
symbol.

============================ =============================================
Quantity                     Value
============================ =============================================
PLL gain                     2^-10 per symbol (time constant 1,024 symbols,
                             bandwidth 311 Hz at 2.0 Mbaud)
Offset range tested          -100 and +100 ppm
Error E at 100 ppm, locked   6,711 words (0.10 symbol)
============================ =============================================

The PLL model runs only in the tests that set an offset (``+PPM``) or
``+PLL``, and ``+PLL_SHIFT`` replaces the gain's shift of 10. The other
tests keep the slave's clock equal to the master's. The fixed-point model
receives the same ADC samples as the design, so every value is still
compared with it.

Both chips share one simulation clock, so a chip can be asked for a sample
before it has sent it, when the slave's instants have moved far from the
master's. The responses stay below 2^-10 of their peak for their first 5.2
(echo) and 9.4 (channel) symbols on the short loop, which leaves room for
the sampling offset, the phase word and the slave's movement. The channel
counts every sample that it is asked for before it was sent and that would
meet its response above 2^-10 of the peak, and a run with any such sample
fails.

Note that the PLL adds a third integrator to the reference pair's loop
while its integrator runs. With the per-symbol gains k_P, k_I and beta of
the phase step, the integrator and the PLL (in symbols), the loop is stable
only while

.. math::

   k_P \left(k_I + \beta k_P\right) > \beta k_I

For a unit pulse, ``KP`` 12 and ``KI`` 4 give k_P = 2^-8 and k_I = 2^-16,
which meets this with beta = 2^-10. The detector's gain falls once the
equalizer has adapted (see Detector study), and with it k_P and k_I, so
the margin shrinks in the later states.

Detector study
~~~~~~~~~~~~~~

This subsection is a proposal under study. The fixed-point model and the
design implement only the detector above.

The detector above takes its error from y(n). Once the equalizer adapts, it
nulls the precursor of y(n) at any sampling phase, because a T/2 equalizer
can rebuild its target at any phase. The detector then keeps no restoring
force, and the phase wanders on the medium and long loops. A replacement
must take its error from something that the equalizer's adaptation cannot
null. It must meet these requirements on every test loop, through
SWITCHOVER and DATA at the loop's rate (test loop specification, section
Link bound and rates), with every loop adapting in every state from
FAR_TRAIN to DATA:

- one lock point, reached from any start across a symbol
- a DATA slicer error within 1 dB of that at the best fixed phase
- a phase word that stays within 4,096 (1/16 symbol) peak to peak from the
  end of the pair's first FAR_TRAIN to the end of DATA

Four detectors were compared on the floating-point model. R is the
reference tap and f_R its value, and each m(n) is scaled like the present
one before the loop gain.

============== ==============================================================
Detector       m(n)
============== ==============================================================
y              The present detector.
Reference path a'(n-1) p(n) - a'(n) p(n-1), with p(n) = f_R u_R(n), the product
               of the reference tap, whose response never adapts. a'(n) is
               the symbol on the line: a(n) in training, and in data mode
               the far end's precoder output rebuilt from the tentative
               decision and the exported taps, a(n) minus the sum of
               b_k a'(n-k), wrapped into [-1, 1).
Tap balance    2^13 (f_{R-1} - f_{R+1}) / f_R. Every adapted equalizer tap
               also leaks by f_j 2^-14 at each update, which ties the taps to
               the phase.
Gradient       -e(n) times the sum over j = 1 to 30 of
               f_j (u_{j-1}(n) - u_{j+1}(n)), the slope of e(n)^2 against the
               sampling phase. Because the reference tap is fixed, the slicer
               MSE of the adapted equalizer still depends on the phase, and
               the slope vanishes only at its minimum.
============== ==============================================================

``make b2b-model B2B_MODEL_PROGRAM=timing`` runs the floating-point receive
chain of the C model (echo canceller, equalizer, feedback equalizer and
timing loop) on two chips of two pairs each, through the back-to-back
channel with the NEXT of one sibling pair and the ADC noise, seed 1. Its
phase words move the samples. The transmitters and precoders are those of
the fixed-point model, and each precoder is loaded with the floating-point
feedback taps of its far end. Segments 2 to 4 last 4,000 symbols,
DUPLEX_TRAIN 5,000, DFE_EXPORT 1,200 and SWITCHOVER 1,500, in which the far
end finishes its frame, sends its marker and then data. DATA lasts 2,500
symbols, and the last 2,000 are measured. A receiver enters data mode when
the far end's first DATA symbol arrives, which stands in for the marker.
The reference tap gives the unit cursor (clamped below 32 on the long loop),
the equalizer's step shift is 6 on the short loop and 2 on the others, and
``I_EN`` is clear. Each detector starts from 8 offsets, k/8 of a symbol, and
each run has four ends. The best fixed phase of an end is the best of 8 runs
with the phase held at k/8 of a symbol. The DATA error is y(n) against the
far end's level at the best lag, modulo 2. For example:

.. code-block:: sh

   make b2b-model B2B_MODEL_PROGRAM=timing B2B_MODEL_LOOP=medium \
     B2B_MODEL_ARGS="-bits 3 -detector gradient -kp 12 -starts 8 -fixed 8"

The table gives, for each loop and detector over its 8 starts and 32 ends,
the lock points as a fraction of a symbol (the arc that holds every end's
final phase, or none when that arc is wider than 1/4 symbol), the ends
whose phase moved by a symbol or more, the DATA error in dB, the worst end
against its own best fixed phase in dB with the count of ends within 1 dB,
and the largest wander after the first FAR_TRAIN and in DATA in phase
words. K_P 12/8 is the gradient with ``KP`` lowered from 12 to 8 at the
start of DUPLEX_TRAIN. The loops' rates are 5 bits on the short loop and
3 bits on the medium and reach loops. The long loop carries no rate and ran
at 3 bits.

====== ========== ==== ============ ===== ============== ========= =========== ======= =======
Loop   Detector   K_P  Lock points  Slips DATA error     Worst end Within 1 dB Wander  In DATA
====== ========== ==== ============ ===== ============== ========= =========== ======= =======
Short  Best fixed      0.5                -36.0 to -38.8
Short  y          12   0.54 to 0.66 0     -16.7 to -38.6 +21.2     12 of 32    6,423   517
Short  Reference  10   0.70 to 0.75 0     -24.0 to -34.3 +13.3     0 of 32     5,267   2,341
Short  Balance    6    none         0     -13.6 to -34.1 +23.7     0 of 32     23,212  3,779
Short  Gradient   12   0.58 to 0.65 0     -9.3 to -38.3  +28.9     13 of 32    2,619   427
Short  Gradient   12/8 0.58 to 0.65 0     -9.9 to -38.9  +27.4     13 of 32    1,555   24
Medium Best fixed      0.75, 0.875        -22.1 to -24.0
Medium y          12   none         16    -7.4 to -15.8  +16.5     0 of 32     73,666  1,651
Medium Reference  10   0.37 to 0.53 0     -5.0 to -13.1  +18.9     0 of 32     15,603  9,345
Medium Balance    6    none         0     -5.0 to -20.7  +18.6     0 of 32     16,575  2,512
Medium Gradient   12   0.90 to 0.97 0     -16.1 to -21.3 +7.9      0 of 32     11,288  1,488
Medium Gradient   12/8 0.91 to 0.04 0     -16.8 to -21.5 +7.2      2 of 32     8,947   85
Reach  Best fixed      0.875              -19.2 to -20.9
Reach  y          12   none         25    -5.7 to -14.5  +15.1     0 of 32     136,820 1,936
Reach  Reference  10   none         0     -5.3 to -10.2  +14.9     0 of 32     37,507  6,867
Reach  Balance    6    none         0     -4.9 to -19.2  +15.3     2 of 32     10,146  1,737
Reach  Gradient   12   none         0     -4.9 to -17.7  +15.2     0 of 32     46,565  1,962
Reach  Gradient   12/8 0.00 to 0.15 0     -6.5 to -18.4  +14.4     4 of 32     25,582  72
Long   Best fixed      any                -5.2 to -5.8
Long   y          12   none         11    -4.9 to -6.7   +0.8      32 of 32    72,035  3,044
Long   Reference  10   none         3     -4.9 to -6.2   +0.8      32 of 32    85,079  17,043
Long   Balance    6    none         0     -5.2 to -5.8   +0.3      32 of 32    816     147
Long   Gradient   12   none         0     -4.9 to -6.0   +0.8      32 of 32    59,356  4,218
====== ========== ==== ============ ===== ============== ========= =========== ======= =======

The shortened segments leave even the best fixed phase short of the rate
on the medium and reach loops, so the present detector and the gradient at
``KP`` 12/8 were also run with segments 2 to 5 at their reset lengths
(16,384, 16,384, 32,768 and 32,768 symbols, option ``-reset-lengths``), with
the best fixed phase measured again at those lengths. In the rows marked
early, each chip lowers ``KP`` to 8 at the end of its first FAR_TRAIN
(option ``-track-early``) in place of the start of DUPLEX_TRAIN:

====== ========== ========== ============ ===== ============== ========= =========== ========= =======
Loop   Detector   K_P        Lock points  Slips DATA error     Worst end Within 1 dB Wander    In DATA
====== ========== ========== ============ ===== ============== ========= =========== ========= =======
Short  Best fixed            0.5, 0.625         -38.9 to -40.4
Short  Gradient   12/8       0.57 to 0.64 0     -38.0 to -41.0 +1.4      28 of 32    555       28
Short  Gradient   12/8 early 0.57 to 0.64 0     -36.6 to -41.4 +2.5      28 of 32    264       39
Medium Best fixed            0.75               -30.1 to -31.7
Medium y          12         none         32    -6.7 to -15.2  +25.0     0 of 32     1,201,673 2,064
Medium Gradient   12/8       0.68 to 0.89 0     -5.0 to -31.7  +26.7     15 of 32    12,823    117
Medium Gradient   12/8 early 0.71 to 0.89 0     -5.0 to -31.7  +26.7     19 of 32    11,083    196
Reach  Best fixed            0.875              -25.0 to -27.1
Reach  Gradient   12/8       0.71 to 0.95 0     -5.5 to -27.0  +21.6     15 of 32    16,259    122
Reach  Gradient   12/8 early 0.89 to 0.95 0     -23.6 to -28.0 +1.5      20 of 32    5,274     79
====== ========== ========== ============ ===== ============== ========= =========== ========= =======

No detector meets the requirements on every loop, so none is proposed for
the fixed-point model yet, and the present detector stays as specified. The
gradient with ``KP`` lowered from 12 to 8 once the pair has acquired is the
candidate to pursue:

- On the short loop at the reset lengths it meets the lock and wander
  requirements. Every start ends between 0.57 and 0.64 symbol, and the
  phase moves at most 264 words after the first FAR_TRAIN (early) and 39
  words in DATA. 28 of 32 ends lie within 1 dB of their best fixed phase,
  the worst 2.5 dB above it. 16 of 32 ends miss the -39.2 dB that 5 bits
  need, as does one end even at its best fixed phase.
- On the medium loop at the reset lengths it carries 3 bits from 7 of the
  8 starts (DATA error -27.6 to -31.7 dB, locks 0.83 to 0.89, wander at
  most 3,039 words with the early gain change), while the present detector
  slips on every end. From a start at 7/8 of a symbol three ends
  misconverge in training (-11 to -14 dB). The run held at 5/8 of a symbol
  misconverges on three ends too, so that failure lies in the training
  rather than in the loop. With the gain changed at DUPLEX_TRAIN the
  slaves move 4,700 to 5,400 words, above the bound.
- The reach loop does not carry 3 bits even at its best fixed phase
  (-25.0 to -27.1 dB against a bound of -31.2 dB). With the early gain
  change every start trains and ends between 0.89 and 0.95 symbol, 20 of 32
  ends lie within 1 dB of their best fixed phase, the worst 1.5 dB above
  it, and the slaves move 4,120 to 5,274 words, just above the bound. The
  lock point moves by 0.05 symbol with the start, because the MSE changes
  little over that span.

At the shortened lengths every candidate falls short:

- On the medium and reach loops even the best fixed phase reaches only -19
  to -24 dB, and without NEXT the medium loop gives the same figures within
  0.5 dB, so the shortened training limits these loops more than the
  timing loop does.
- The reference path locks to one phase on the short loop, but that is the
  phase where the raw pulse's first precursor and postcursor are equal,
  0.2 symbol after the best one. On the medium loop it locks 0.3 symbol
  before the best phase, and on the reach loop it has no single lock point.
- The tap balance does not pull the phase to one point, and on the short
  loop every end finishes at least 3.2 dB above its best fixed phase.
- From a start at 5/8 of a symbol on the short loop the phase stays within
  0.01 symbol of its start, yet DUPLEX_TRAIN misconverges on every end
  (training MSE -15.8 to -22.3 dB, with the present detector and the
  gradient alike), where the run held at that phase trains to -35.0 to
  -38.5 dB. At the reset lengths every start trains.
- On the long loop no detector and no fixed phase carries data, because the
  loop carries no rate. Its rows show only that every detector keeps the
  same error, and that the balance detector holds the phase still.

Not yet run: seeds other than 1, NEXT from three sibling pairs (the model
holds two pairs per chip), the reference path and the tap balance at the
reset lengths, the long loop at the reset lengths, a finer grid of fixed
phases, and the fixed-point model.

Decision unit in training
-------------------------

In training, in DFE_EXPORT and in SWITCHOVER until the far end's marker, the
far end sends 2-PAM. A 64-tap decision feedback equalizer with zero-delay
decisions removes the postcursors:

.. math::

   S(n) = \sum_{k=1}^{64} b_k(n)\, a(n-k), \qquad
   y(n) = \mathrm{sat}_{20}\left(z(n) - ((S(n) + 2^6) \gg 7)\right)

S is exact (LSB 2^-22), because every a(n - k) is +0.5 or -0.5. The decision
is a(n) = +0.5 if y(n) is zero or positive, else -0.5, and the error is
e(n) = sat16(y(n) - a(n)). e(n) drives the equalizer and feedback updates,
the echo canceller's decision source, the timing detector and the MSE
monitor.

The feedback update with e(n) is written in slots 0 to 7 of frame n + 1:

.. math::

   b_k(n+1) = \mathrm{sat}_{24}\left(b_k(n) + \sigma(n-k)\, D_b\right), \qquad
   D_b = (e(n)\, 2^5 + 2^{\mu_b - 1}) \gg \mu_b

sigma(n - k) is +1 for a(n - k) = +0.5 and -1 otherwise, and mu_b is
``RX_DFE_CTRL.MU_SHIFT`` (6 to 20). Because the decisions are 2-PAM, the
products are sign changes. The update is written when the state in frame n
adapts the feedback equalizer, the equalizer is started
(``SEQ_STATUS.FFE_ON`` as it stands in slot 47 of frame n), symbol n is not
in a segment guard, the receiver is in training mode, and no snapshot of the
feedback equalizer is in force in frame n + 1. The coefficients are zero
after reset.

The feedback equalizer waits for the equalizer because the timing loop
acquires in the FAR_TRAIN symbols before ``RX_FFE_CTRL.START``. A feedback
equalizer that already cancels the postcursors leaves the detector only the
precursor, and the loop can then settle about half a symbol late, where the
cursor is no larger than the first postcursor and training misconverges.

The decision a(n) is made in slot 39 of frame n and z(n + 1) is complete in
slot 37 of frame n + 1, so every term of S(n + 1) is known at the start of
frame n + 1. The whole sum is formed ahead, after the update, and the
one-symbol feedback deadline has 46 slots to spare.

The update of frame n + 1 writes taps 1 to 8 in slot 0, taps 9 to 16 in
slot 1 and so on up to taps 57 to 64 in slot 7. It uses the mu_b in force in
frame n, the frame of e(n). The sum reads taps 1 to 4 in slot 8, taps 5 to 8
in slot 9 and so on up to taps 61 to 64 in slot 23, so a window write is part
of S(n) only when it completes before the slot that reads its tap.

The decision history holds one bit per symbol, shifted in with every
decision in every mode. The bit is 1 when y(n) is zero or positive, which in
data mode is the sign of the tentative decision. A reset clears the history,
and a cleared bit counts as a(n - k) = -0.5.

Decision unit in DATA
---------------------

The receiver enters data mode with the symbol after the far end's marker
(startup specification), and from then on y(n) = z(n). Data mode also holds
in every frame whose state is DATA. It ends when the state is none of
DFE_EXPORT, SWITCHOVER and DATA, in the first frame of every entry into
DFE_EXPORT, and while the pair is in reset. Whether symbol n is in data mode
is decided in slot 38 of frame n. The far end's
precoder wraps its output, so z(n) lies on the extended constellation, and
every slicer below works modulo 2. b is the receive rate of the symbol
(``RATE.RX_BITS`` in force for its receive DATA symbol index), M = 2^(b+1)
and h = 2^(14 - b), which is 1/M in Q4.15 units.

The far end's precoder subtracts the feedback taps that this receiver
exported, which are the postcursors of y(n) for a cursor of 1. With x(n) the
far end's precoded symbols and g the cursor of y(n) at the export, z(n) is
g (a(n) + 2m) + (1 - g) times the sum of b_k x(n - k) for an integer m, so
the error carries (g - 1) x(n) and the modulo interval shrinks to 2g. The
reference value of the equalizer must therefore give a cursor of 1 (section
Equalizer). At 3 bits per symbol a cursor of 0.91 leaves an error of up to
1.4 h, the slicer error becomes uniform over [-h, h), and the equalizer and
the timing loop, which follow the tentative decision, walk away from the
far end's symbols.

Tentative decision
~~~~~~~~~~~~~~~~~~

The tentative decision is the nearest odd multiple of h,
a(n) = 2h floor(y(n) / 2h) + h, and e(n) = y(n) - a(n), which lies in
[-h, h). a(n) is taken from y(n) as it is, without reduction modulo 2, so it
can lie outside [-1, 1) when y(n) does. It drives the equalizer, the echo
canceller and the timing loop as in training. The feedback equalizer is off in data mode.

Branch metrics
~~~~~~~~~~~~~~

Subset j (0 to 3) holds the levels with index i = j mod 4, and its points
on the extended constellation are A_j + 8h t for integers t, with
A_j = (2j + 1 - M) h. For each subset:

.. math::

   q_j = \left\lfloor \frac{y - A_j + 4h}{8h} \right\rfloor, \quad
   r_j = y - A_j - 8h\, q_j, \quad
   \rho_j = \left\lfloor \frac{r_j}{2^{9-b}} \right\rfloor, \quad
   BM_j = \frac{\rho_j (\rho_j + 1)}{2}

r_j lies in [-4h, 4h), rho_j in [-128, 127] and BM_j in [0, 8128]. The
metric is symmetric about the subset point, because rho and -1 - rho give
the same value. The uncoded bits of the nearest point are
t_j = q_j mod 2^(b-1).

Trellis decoder
~~~~~~~~~~~~~~~

The decoder has the 16 states s3 s2 s1 s0 of the transmitter's encoder.
From state s with input u the branch carries subset 2u + s0. The two
predecessors of a state s' differ only in s2: they have s0 = s3',
s1 = s0' xor s3', s3 = s2', and their inputs are u = s1' xor s2, so their
subsets are j = 2(s1' xor s2) + s3'.

Path metrics are 17-bit numbers that wrap. A metric a is less than b when
(a - b) mod 2^17 is 2^16 or more. For each state the add-compare-select
forms (PM(p) + BM_j) mod 2^17 for both predecessors p and keeps the smaller.
On a tie it keeps the predecessor with s2 = 0. It stores the kept s2 as the
survivor bit of the state. The best state is the one with the smallest
metric, and on a tie the lowest-numbered one. At receive DATA symbol 0 the
metric of state 0 is 0 and every other metric is 16256, because the far
end's encoder starts in state 0. Receive DATA symbol 0 is the first symbol of
each run of data mode. The wrap of ``RX_DATA_INDEX`` to zero does not
restart the decoder.

The modular comparison is exact because no two compared metrics differ by
2^16 or more. Every state can be reached from every state in exactly four
steps, and branch metrics are at most B = 8128 and never negative. So from
the fifth symbol on, every metric is at most the smallest metric of four
symbols earlier plus 4B, and none is below it, which bounds the spread of
the metrics by 4B. In the first four symbols the spread is at most the
initial 2B plus B per symbol, so at most 5B. Two candidates of one state
differ by at most the spread plus B, which is 6B = 48768, below 2^16.

Traceback
~~~~~~~~~

After the add-compare-select of symbol n, the decoder starts at the best
state and follows the survivor bits of symbols n, n - 1, down to n - 47,
48 steps. The last step gives the state and the input u of symbol n - 47,
and so its subset j = 2u + s0. The decoded bits of symbol n - 47 are
c(0) = u and c(i) = bit i - 1 of t_j for i = 1 to b - 1, with t_j and b
stored when that symbol was sliced. Each symbol keeps its own rate through
the traceback, so a rate change never decodes a symbol with another
symbol's bit count. The store holds 49 symbols of 16 survivor bits, four
t_j values and the rate.

The decoded bits are descrambled with the far end's DATA scrambler
polynomial (datapath specification, Role polynomials),
d(k) = c(k) xor c(k - a) xor c(k - 23), where a is 18 if the far end is the
master and 5 if it is the slave. The bits are taken in the order c(0) to
c(b - 1), and the descrambler state is all ones at receive DATA symbol 0.
The b bits form one payload beat with d of bit i in beat bit i, and the
beat carries b as its bit count.

The beat of a symbol sliced in frame N enters the 16-beat receive FIFO at
the edge that ends slot 45 of frame N + 48. A beat that finds the FIFO full
is dropped and counted as an overrun (interface specification). A beat
that arrives in a cycle in which a beat leaves the full FIFO takes its place
and is not dropped. When data mode ends, the decoder is cleared and the beats
not yet released are discarded. Beats already in the FIFO stay there.

The growth of the best metric, (PM_best(n) - PM_best(n - 1)) mod 2^17, lies
in [0, B]. It feeds the path-metric monitor that detects a lost far end
(startup specification). For symbol 0 the previous value is taken as 0.
The growth of symbol n is a one-cycle pulse in slot 45 of frame n.

Export frame receiver
---------------------

In DFE_EXPORT and SWITCHOVER the receiver looks for the far end's export
frames and its marker. The bit of symbol n is 1 when a(n) = +0.5. The bits
are descrambled with the far end's training polynomial,
e(n) = s(n) xor s(n - k) xor s(n - 15), where k is 14 if the far end is the
master and 11 if it is the slave. The descrambler is self-synchronizing and
runs every symbol. Its history is zero after a reset. The deframer takes the
bits of training-mode symbols in DFE_EXPORT and SWITCHOVER only, so it
stops with the marker and keeps its state until the next entry into
DFE_EXPORT.

The deframer has three states. It starts in SEARCH, with every flag below
clear, when the pair enters DFE_EXPORT.

SEARCH. After each bit, the last 32 bits are compared with the sync word
``0x1ACFFC1D``, first bit most significant. A match moves to RECEIVE.

RECEIVE. The next 1048 bits are the header, the 64 coefficients (tap 1
first, each most significant bit first) and the CRC of the datapath
specification. The frame is good when its CRC matches and its header rate
is 3 to 6. Until the first good frame, each coefficient is written into the
precoder staging bank as soon as its 16 bits are in. At the end of the first
good frame the flag ``HOLD_FAR`` is set, both copies of ``RATE.RX_BITS``
take the header rate, and the position is locked. Later frames write
nothing. A good frame with its acknowledge bit set sets ``FAR_ACK``. Good
and bad frames are counted in ``CNT_EXPORT_GOOD`` and ``CNT_EXPORT_BAD``.
``FAR_BITS`` shows the header rate of the last good frame, and it is cleared
with the flags.
The deframer then moves to POSITION.

POSITION. The bit after a frame's CRC is a frame position. If the 32 bits
from the position match the sync word, the deframer moves to RECEIVE.
Otherwise, if at least 112 of the 128 bits from the position are one, it
has found the far end's marker. It sets ``FAR_MARKER``, and the receiver
enters data mode with the next symbol. Otherwise, with the position locked,
it waits for the next position 1080 bits later, and without the lock it
moves to SEARCH after the 128th bit. The marker is recognized only at a
frame position, because the coefficient field can hold long runs of ones.

A marker with more than 16 bit errors is not found. The far end sends it
once and then sends DATA symbols, so the deframer, with its position
locked, goes on testing every position 1080 bits apart and finds neither a
sync word nor a marker there. ``FAR_MARKER`` stays clear, the receiver
stays out of data mode, and the pair fails at the export timeout (startup
specification, section Export and switch-over).

Each staging-bank write and each event of the export frame receiver is a
one-cycle pulse in slot 41 of the frame whose bit completed it. The flags
change at the edge that ends slot 40.

Slot plan
---------

The receiver's work in frame n is listed below, apart from the chain from
residual_0(n) to the deltas, which is in the deadline table of the echo
canceller specification.

=================================================== ===================
Event                                               Slot of frame n
=================================================== ===================
Feedback update with e(n - 1)                       0 to 7
Equalizer update with e(n - 1)                      0 to 10
d_1(n) drained                                      8
Feedback sum S(n)                                   8 to 35
DC removal, gain, dg_1(n)                           9 to 12
Filtered symbols xf_0(n) and xf_1(n)                11 to 30
Equalizer sum of taps 1 to 31                       11 to 29
Tap pair i read for the filter and xf               26 - i
residual_1(n)                                       13
d_0(n) drained                                      20
DC removal, gain, dg_0(n)                           21 to 24
Slicer input y(n)                                   38
Decision a(n) and error e(n)                        39
Branch metrics (data mode)                          40
Export frame receiver, bit of symbol n              40
Timing detector m(n)                                40 to 42
Add-compare-select                                  41
Best state                                          42, 43
I(n) and Theta(n)                                   43
Traceback of symbol n, one step a slot              44 to 43 of frame n + 1
=================================================== ===================

Apart from window writes, equalizer and feedback coefficients change only
in slots 0 to 10, so a window read in slots 11 to 47 returns the values that
form z(n) and y(n). Tap pair 0 is read last, in slot 26, because tap 1
needs residual_1(n). Tap 0 is multiplied in slots 34 and 35, when
residual_0(n) arrives, as the deadline table of the echo canceller
specification gives. The receive unit hands xf_0(n) and xf_1(n) to the echo
canceller in slot 31 and z(n) to the decision unit in slot 38.

A global or pair reset clears every value of this document, the histories
of residuals, decisions and symbols included, and puts the deframer in
SEARCH.
