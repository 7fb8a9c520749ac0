Test loops
==========

The loop tests run one instance, or two instances back to back, through
models of a telephone pair, the line interface and the sibling pairs. A
generator written in Python with NumPy and SciPy computes the impulse
responses of these models from the constants below and writes them as
integer tables into ``dv/tests/cases/``. The testbench forms every ADC
sample from the tables and gives the same samples to the RTL and to the C
model. So the loop model needs no bit-exactness of its own, only
reproducibility.

Loop
----

The loops are 24 AWG (0.51 mm) polyethylene-insulated pairs. Their primary
constants follow the parametric model of ITU-T G.996.1, *Test procedures for
digital subscriber line (DSL) transceivers*, Annex A, with f in Hz:

.. math::

   R(f) = \left(r_{0c}^4 + a_c f^2\right)^{1/4}, \quad
   L(f) = \frac{l_0 + l_\infty (f/f_m)^b}{1 + (f/f_m)^b}, \quad
   G(f) = g_0 f^{g_e}, \quad
   C(f) = c_\infty

=========== ======================= ===========
Constant    Value                   Unit
=========== ======================= ===========
r_0c        174.55888               ohm/km
a_c         0.053073481             ohm^4/(km^4 Hz^2)
l_0         617.295                 uH/km
l_inf       478.971                 uH/km
b           1.1529766
f_m         553.760                 kHz
c_inf       50                      nF/km
g_0         234.87476e-15           S/km
g_e         1.38
=========== ======================= ===========

A loop of length l is the two-port with gamma = sqrt((R + jwL)(G + jwC)),
Z_0 = sqrt((R + jwL) / (G + jwC)), A = D = cosh(gamma l),
B = Z_0 sinh(gamma l) and C = sinh(gamma l) / Z_0. The four test loops
are:

======== ========= ===================================== ==========
Loop     Length    Insertion loss at 500 kHz and 1 MHz   RX_GAIN
======== ========= ===================================== ==========
Short    0.5 km    7.2 dB, 10.3 dB                       1.0
Medium   1.5 km    21.4 dB, 30.7 dB                      1.0
Long     3.0 km    42.7 dB, 61.3 dB                      2.0
Reach    1.7 km    24.3 dB, 34.8 dB                      1.0
======== ========= ===================================== ==========

The insertion losses are those of the model between 135 ohm terminations
and serve as a check of the generator. The last column is the receiver gain
that the loop tests program. The ERLE tests use the short, medium and long
loops. The reach loop is the longest loop that carries data at 3 bits per
symbol (section Link bound and rates), because the long loop carries none.

Line interface
--------------

Each end drives its pair from a source resistance R_s = 135 ohm and
terminates it with the same resistance. The DAC is a zero-order hold at 4/T
(8 MHz), and the source voltage equals the DAC sample value (1 V at full
scale). A line transformer adds a first-order high-pass at 10 kHz to the
transmit path and another to the receive path. The receive path then has a
third-order Butterworth low-pass at 1.5 MHz, and the ADC sample is twice the
receive voltage, rounded to 16 bits and saturated.

The hybrid subtracts a replica of the transmit voltage formed with a
balance impedance Z_b = 135 ohm: V_rx = V_L - V_s Z_b / (Z_b + R_s). With
Z_in = (A R_s + B) / (C R_s + D), the input impedance of the terminated
loop, the echo and channel transfer functions of the line are

.. math::

   H_e = \frac{Z_{in}}{Z_{in} + R_s} - \frac{Z_b}{Z_b + R_s}, \qquad
   H_c = \frac{R_s}{A R_s + B + C R_s^2 + D R_s}

The trans-hybrid loss is :math:`\mathrm{THL}(f) = -20 \log_{10} |2 H_e(f)|`,
the echo against the matched line voltage V_s / 2. With the resistive
balance it runs from about 5 dB between 50 and 100 kHz to about 26 dB at
1.5 MHz, so the echo is largest at low frequencies, as with a real
compromise network. The responses that reach the ADC are H_e and H_c
multiplied by the hold, both transformers, the low-pass and the ADC gain
of 2.

Crosstalk
---------

Each of the three sibling pairs q couples into pair p at the same end
through

.. math::

   H_{next}(f) = k \sum_{i=1}^{64} \sigma_i \, \frac{j f}{1\,\mathrm{MHz}}\, e^{-2 \gamma(f) x_i}

with coupling points x_i drawn uniformly on [0, l] and signs sigma_i of
+1 or -1, both from a generator seeded with p and q. k is chosen so that the
mean of :math:`|H_{next}|^2` from 100 kHz to 1 MHz equals the mean of
8.536e-15 f^1.5 over the same band, the one-disturber form of the 1 %
worst-case NEXT model of ANSI T1.417, *Spectrum Management for Loop
Transmission Systems*. H_next acts on the disturber's matched line voltage
V_s / 2 and passes through the receive transformer, the low-pass and the
ADC gain. NEXT is added in the data-mode runs and in the four-pair runs, and
left out of the ERLE runs.

Noise
-----

White Gaussian noise with a standard deviation of 2^-15 of full scale (one
ADC LSB) is added at the ADC input before rounding. With the test shaper
this keeps the noise about 60 dB below the echo of the test loops, above the
55 dB ERLE target.

Sampling
--------

Both instances run from one clock, so the two ends are frequency-locked and
each phase word only moves the sampling instant. ADC sample k of pair p is
taken at t_k = (k / 2 + tau_p + theta_p / 65536) T, where theta_p is the
pair's phase word when the sample is taken and tau_p a fixed offset that
each test chooses. DAC sample m of a source starts at m T / 4 + tau_d, the
nominal time of its strobe. Each source contributes the sum over its DAC
samples u_m of h(t_k - m T / 4 - tau_d) u_m, with h taken at the table step
nearest the instant (ties rounded up). The converter strobes follow the
rules of the interface specification, and their jitter moves neither
instant.

Generator
---------

For each loop the generator writes the echo response, the channel response
and the 12 NEXT responses of a four-pair end. Each table holds the response
to one DAC sample of value 1.0 at steps of T / 256 over 400 symbol periods,
as 24-bit integers in Q1.22. It forms each table in four steps:

1. Evaluate the product of the transfer functions on the grid of a real
   inverse FFT with 2^17 points at 256 / T (512 symbol periods), with the
   DC point set to zero (the transformers block DC), and multiply it by a
   delay of 8 symbol periods.
2. Take the inverse FFT, scale it by the grid spacing, and check that the
   last 64 symbol periods hold less than 10^-7 of the energy, so that no
   tail wraps around.
3. Keep the first 400 symbol periods and round to Q1.22, checking the range.
4. Form the echo as the canceller sees it, with the test shaper and the
   loop's ``RX_GAIN``, at every table step as sampling phase, and check that
   the sum of :math:`|c_{q,k}|` over the 384 taps of a phase stays below
   1.9, so that no echo accumulator or estimate can saturate (echo
   canceller specification).

The parametric line model is not exactly causal. A part of the echo about
45 dB below its energy falls within three symbol periods before t = 0. The
delay of step 1 makes every response causal and acts as 8 symbol periods of
extra delay in every path, which the 384-tap span and the segment guards
absorb.

The testbench forms each ADC sample in integers. It adds the products of the
table entries with the 16-bit DAC samples of every source, shifts the sum
right by 17 to Q0.20, adds noise from ``$dist_normal`` with the test's seed,
mean 0 and standard deviation 32. With v the result, the ADC sample is
sat16((v + 2^4) >> 5).

The loop tests program both shaper banks with a 96-tap Kaiser-windowed
(beta 6) sinc interpolator with its cutoff at half the symbol rate, with the
same gain at DC for each phase, rounded to Q1.14.

Shaper scale
~~~~~~~~~~~~

You must scale a shaper so that the DAC cannot clip at the largest transmit
level. In data mode the precoder's output takes every Q0.11 value from -1.0
to 1 - 2^-11 (datapath specification, section Precoder), so its largest
magnitude is 1.0, twice that of the 2-PAM training and export symbols. The
rule is therefore that for every phase p the sum of :math:`|h[4k + p]|` over k = 0
to 23 must not exceed 16383 in Q1.14. Every DAC sample then stays within
plus or minus 32764 for any symbol sequence. Phase 2, which lies halfway
between two symbols, has the largest sum.

The generator starts from unit gain at DC and lowers the scale until the
rounded taps meet the rule, and it fails if they do not. This gives the test
shaper a gain of 0.436 at DC (7147 in Q1.14) and a phase-2 sum of 16382.

The test ``ec_erle_short_clipping`` keeps the earlier scale on purpose. It
programs the same interpolator at unit gain at DC, whose phase-2 sum is
37556, so the DAC saturates on training symbols. It checks that DAC samples
do reach full scale, that the design still matches the model through the
saturation, and that the short loop still reaches 55 dB. Every other ERLE
test checks that no DAC sample reaches full scale.

Generator results
~~~~~~~~~~~~~~~~~

The generator prints these results for the test loops, with the canceller's
d_0 taken at DAC phase 2 and d_1 at DAC phase 0 of the symbol:

====================================== ======== ======== ======== ========
Result                                 Short    Medium   Long     Reach
====================================== ======== ======== ======== ========
Largest sum of :math:`|c_{q,k}|`       0.296    0.316    0.619    0.316
Echo energy beyond the 384-tap span    -88.2 dB -80.3 dB -69.5 dB -78.9 dB
Echo above one ADC LSB                 59.9 dB  59.7 dB  59.6 dB  59.7 dB
Least-squares ERLE, linear echo        59.4 dB  59.2 dB  58.7 dB  59.1 dB
Least-squares ERLE, training, d_0      59.8 dB  59.6 dB  59.2 dB  59.6 dB
Least-squares ERLE, training, d_1      59.5 dB  59.3 dB  58.9 dB  59.3 dB
Same, clipping shaper, d_0             57.1 dB  57.4 dB  57.3 dB  57.4 dB
Same, clipping shaper, d_1             48.4 dB  48.2 dB  48.2 dB  48.2 dB
====================================== ======== ======== ======== ========

With 2-PAM training the test shaper reaches 0.491 of full scale and no DAC
sample saturates. The clipping shaper reaches 1.125 of full scale, and
0.19 % of its DAC samples saturate. The training rows fit 384 taps to 18,616
symbols of the master training sequence through the shaper, with the DAC's
rounding and saturation and the ADC noise and rounding. The linear row takes
the echo and the noise alone. Run ``make loops`` to write the tables again
and print these results.

Link bound and rates
--------------------

Each test loop is assigned the rate that the link must carry on it. The
rate follows from the loop's bound, the slicer MSE that a floating-point
receiver of the design's structure reaches on the loop: a 32-tap T/2
equalizer and a 64-tap feedback equalizer with correct past decisions,
solved for minimum MSE at the best sampling phase.

The generator forms the symbol response of the channel and of the NEXT of
the three sibling pairs through the test shaper, from the responses of
steps 1 and 2 before rounding. It samples them at T/2 at 32 phases across a
symbol and solves the Wiener equations at each phase for every decision
delay that keeps the cursor inside the equalizer's span. The symbols of the
far end and of the disturbers have the power of the precoder's output (1/3,
uniform on [-1, 1)). The noise is one ADC LSB plus the ADC rounding
(LSB^2 / 12). The NEXT is sampled at the same phase as the channel. The MSE
is taken unbiased, that is divided by the cursor of the solution, because
the precoder needs a cursor of 1. The residual echo and the rounding of the
DAC, the coefficients and the exported taps are left out. The bound of a
loop is that of its worst pair, each pair at its own best phase.

A rate of b bits per symbol needs the DATA slicer error at which an error
event at the trellis code's free distance has a probability of 10^-6. The
squared free distance is 11 times the squared level spacing 2^-b, so

.. math::

   \sigma_b^2 = \left(\frac{\sqrt{11}\; 2^{-b}}{2 \times 4.753}\right)^2

where Q(4.753) = 10^-6. A loop carries the highest rate whose need lies at
least 3 dB above its bound. The reach loop is the longest loop, on a grid of
0.05 km between the medium and the long loop, whose bound carries 3 bits.
The generator finds it by bisection and fails if it differs from the length
listed under Loop.

==== ============
Bits Needed error
==== ============
3    -27.2 dB
4    -33.2 dB
5    -39.2 dB
6    -45.3 dB
==== ============

``make loops`` prints these bounds and rates:

======== ======================= ================= ==============
Loop     Bound, worst pair       Other pairs       Rate
======== ======================= ================= ==============
Short    -48.1 dB (pair 3)       -48.6 to -50.2 dB 5 bits
Medium   -34.4 dB (pair 2)       -34.7 to -36.5 dB 3 bits
Long     -15.8 dB (pair 2)       -16.2 to -17.1 dB none
Reach    -31.2 dB (pair 2)       -31.4 to -33.5 dB 3 bits
======== ======================= ================= ==============

The short loop misses 6 bits by 0.2 dB of the margin, and 4 bits on the
medium loop would need 1.8 dB more. The NEXT of the long loop lies only 19
to 23 dB below its channel, so no equalizer brings it near 3 bits.

The reach loop has tables of its own (``echo_reach.mem``,
``channel_reach.mem`` and ``b2b/reach``), which no ERLE test uses. The
bounds and the reach search add about two minutes to ``make loops``.
