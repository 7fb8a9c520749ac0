Echo canceller and step control
===============================

Each pair cancels the echo of its own transmitter with 384 taps for each of
the two receive phases. One pass per frame forms all 768 filter products and
all 768 coefficient updates on 16 filter lanes and 16 update lanes, so every
slot of the frame reads one row of the coefficient RAM and writes one row
back. The step size comes from the NLMS step control, which tracks the
transmit power P(n) and forms g(n) = mu / (eps + P(n)) with a reciprocal
pipeline. This document gives the arithmetic as the fixed-point C model
computes it. "Round", "saturate" and "wrap" are used as defined in the
datapath specification.

Filter
------

Pass n runs in frame n. Its phase-0 half estimates the echo in d_0(n), the
sample drained in slot 20 of frame n. Its phase-1 half estimates the echo in
d_1(n + 1), the sample drained in slot 8 of frame n + 1:

.. math::

   \mathrm{echo}_0(n) = \sum_{k=0}^{383} c_{0,k}(n)\, x(n-k), \qquad
   \mathrm{echo}_1(n+1) = \sum_{k=0}^{383} c_{1,k}(n)\, x(n-k)

c_q,k(n) is the coefficient as pass n reads it. Both halves of pass n use
x(n) as their newest symbol, and the older sample
d_1(n) is cancelled by the phase-1 half of pass n - 1. This is what makes
residual_1(n) available early in frame n, ahead of the equalizer (see the
deadline table). The receiver subtracts the estimates from the gained
samples dg_p (receiver specification).

=================================== ================ ==========================================
Quantity                            Format           Note
=================================== ================ ==========================================
Coefficient c_q,k                   26 bits Q2.23    range [-4, 4), saturating
Filtered symbol xf_q                16 bits Q4.11    saturating
Product c x                         38 bits          LSB 2^-34
Lane accumulator                    40 bits          LSB 2^-34, range [-32, 32), saturating
Reduction sum                       44 bits          LSB 2^-34, exact
Echo estimate echo_p                20 bits Q1.18    saturating
Transmit power P                    32 bits unsigned Q1.31, LSB 2^-22 with the decision source
Step gain g                         28 bits unsigned LSB 2^-32, saturating
Step delta                          24 bits          LSB 2^-30, saturating
Step size mu                        16 bits unsigned LSB 2^-24
Regularization eps                  16 bits unsigned LSB 2^-23, at least 1
=================================== ================ ==========================================

Accumulation and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Row t (0 to 47) holds phase q = floor(t / 24), and lane j of the row holds
tap k = 16 (t mod 24) + j. Each product enters its lane accumulator without
a shift. The first row of a half loads the accumulator with its product, and
every later row of the half adds its product and saturates the sum to 40
bits. After the last row of a half, a four-level tree adds the 16 lane
values exactly into the 44-bit sum S, and the estimate is

.. math::

   \mathrm{echo}_q = \mathrm{sat}_{20}\left((S + 2^{15}) \gg 16\right)

A 384-tap sum at full coefficient range would need 47 bits, so the format
relies on the echo path being small. Because :math:`|x| \le 1`, no lane
accumulator and no estimate saturates while :math:`\sum_k |c_{q,k}| < 2`
for each phase. The test loops stay below this bound
(test loop specification).

Saturation is counted and still used as the result. ``CNT_EC_ACC_SAT``
increments once for each half pass in which a lane addition or the final
rounding saturated. ``CNT_EC_COEF_SAT`` increments by the number of
coefficient updates that saturated. Either increment sets
``IRQ_STATUS.SATURATION``.

Adaptation
----------

The update is delayed LMS with a delay of one symbol: pass n + 1 applies the
error of symbol n to the coefficients it reads, and writes them back:

.. math::

   c_{q,k}(n+2) = \mathrm{sat}_{26}\left(c_{q,k}(n+1) +
   \left((\delta_q(n)\, m_{q,k}(n) + 2^{17}) \gg 18\right)\right)

The error source depends on the state in frame n, as listed in the startup
specification:

=========================== ============================= =============================
Source                      delta_q(n)                    m_q,k(n)
=========================== ============================= =============================
Residual (ECHO_TRAIN)       g(n) r_0(n) for q = 0,        x(n - k)
                            g(n) r_1(n + 1) for q = 1
Decision (full-duplex)      g(n) e(n) for both phases     xf_q(n - q - k)
=========================== ============================= =============================

Here r_p is residual_p (20 bits Q1.18) and e(n) is the slicer error
(16 bits Q0.15). The error enters the delta multiplier as a 20-bit Q1.18
value, e(n) shifted left by 3. With that value called err,

.. math::

   \delta = \mathrm{sat}_{24}\left((g \cdot \mathrm{err} + 2^{19}) \gg 20\right)

x(n - k) is sign-extended into the 16-bit multiplier operand, where it has
the same LSB as xf.

Filtered symbols
~~~~~~~~~~~~~~~~

The decision source reaches the echo coefficients through the T/2
equalizer, whose newest input is residual_0(n) and whose taps f_2i and
f_2i+1 see residual_0(n - i) and residual_1(n - i). The gradient of e(n)
with respect to c_q,k is therefore the symbol sequence filtered by the
equalizer's phase-q taps:

.. math::

   xf_q(n) = \mathrm{sat}_{16}\left(\left(\sum_{i=0}^{15} f_{2i+q}(n)\, x(n-i)
   + 2^{17}\right) \gg 18\right)

f(n) is the coefficient set that forms z(n), with the reference tap at its
fixed value. Each xf value is computed once, stored in the RAM next to the
taps of its phase and shifted along like x, so the update of tap k uses the
value computed k symbols earlier.

Sign conventions
~~~~~~~~~~~~~~~~

The residual is r = dg - echo, so dr / dc_q,k = -x. The slicer error is
e(n) = y(n) - a(n), and y(n) rises with z(n), which falls with each echo
estimate, so de(n) / dc_q,k = -xf_q(n - q - k). Both updates step against
the gradient of the squared error, so both add +delta m. The equalizer, in
contrast, subtracts its step (receiver specification).

Why the decisions drive the update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the full-duplex states the raw residual still contains the far-end
signal. It is uncorrelated with x, so it only adds gradient noise, but that
noise is as strong as the received signal. To keep the excess echo about
45 dB below the far-end signal, which a 128-PAM slicer needs, the
normalized step must stay below about 6e-5, and the canceller's time constant
(384 taps divided by the step) becomes several million symbols, that is
seconds. The slicer error has the far-end signal removed, so the gradient
noise falls to the slicer noise, and the step can be several hundred times
larger. In half-duplex ECHO_TRAIN the far end is silent, the raw residual is
the exact error, and no trained equalizer is needed, so the residual source
is used there.

Update conditions
~~~~~~~~~~~~~~~~~

Pass n + 1 writes updated coefficients only when all of these hold:

- the state in frame n has an error source (startup specification)
- F(n) = 384 (below)
- symbol n is not in a segment guard (startup specification)
- ``EC_CTRL.FREEZE`` is clear at the start of frame n + 1
- no snapshot of the echo coefficients is in force in frame n + 1

Otherwise the pass writes every coefficient back unchanged and counts no
update. A delta register is loaded with zero when frame n has no error
source. The delay lines of x and xf are shifted by every pass either way.

F(n) counts the symbols up to and including x(n) sent with the transmitter
on. It is zero for a silent symbol (the transmitter's ``on`` flag clear),
otherwise min(F(n - 1) + 1, 384), and it is zero after reset. So the
canceller holds while the transmitter is off and for the first 384 symbols
after it turns on, until the delay line holds only transmitted symbols.

The transmitter is on for every symbol that is not silent, that is for
training, export, marker and DATA symbols, including a DATA symbol whose
value is zero. Its ``on`` flag carries this to the step control.

RAM organisation
----------------

The coefficients and delay lines of a pair live in one logical two-port
array of 48 rows by 864 bits behind the project's two-port RAM wrapper. Lane
j of a row uses bits 54j + 53 to 54j:

======= ===================================================
Bits    Field
======= ===================================================
25:0    coefficient c_q,k
37:26   x_old, the symbol x(n - 1 - k) when pass n reads it
53:38   xf_old, the value xf_q(n - 2 - q - k) when pass n reads it
======= ===================================================

The array maps to 27 ``RM_IHPSG13_2P_64x32_c2`` macros per pair (108 for
four pairs). Macro i holds row bits 32i + 31 to 32i in words 0 to 47, and
words 48 to 63 are unused. One port reads and the other writes.

When pass n reads row t, the shifted fields of lane j are those of lane
j - 1. Lane 0 takes those of lane 15 of row t - 1, and lane 0 of the first
row of phase q takes the new values x(n) and xf_q(n - 1 - q). The filter multiplies the coefficient
as read by the shifted x. The residual source multiplies delta by x_old,
the decision source multiplies it by the shifted xf. The write-back holds
the updated coefficient and both shifted fields.

Schedule and deadlines
----------------------

Row t is read in slot t of every frame. Its pipeline is:

==================================================== ==========
Step                                                 Slot
==================================================== ==========
Read address                                         t
Clearing, shift and operand choice, registered       t + 1
Filter and update multiplies, two stages             t + 2, t + 3
Accumulation, update addition and saturation         t + 4
Write-back                                           t + 5
==================================================== ==========

Every multiply starts at the operand registers of its lane, which take the
row from the macro output. Rows 43 to 47 are written in slots 0 to 4 of the
next frame. A slot never reads and writes the same row. The chain from the
samples of frame n to the deltas of pass n + 1 is below. Slots from 48 on are in frame n + 1 (slot 49
is slot 1 of frame n + 1). An event listed in slot s has its result from
slot s + 1.

====================================================== ============ ===============
Event                                                  Slot         Margin (slots)
====================================================== ============ ===============
Phase-0 rows read                                      0 to 23
Phase-0 reduction, four levels                         28 to 31
echo_0(n) rounded and saturated                        32
residual_0(n)                                          33
Residual source: g(n) r_0(n), multiply and round       34 to 37     11
Equalizer tap-0 product                                34, 35
Equalizer sum, rounding, z(n)                          36, 37
Slicer input y(n)                                      38
Decision a(n) and error e(n)                           39
Decision source: g(n) e(n), multiply and round         40 to 43     5 and 29
Phase-0 delta register loaded                          49
First phase-0 update multiply of pass n + 1            50
Phase-1 rows read                                      24 to 47
Phase-1 reduction                                      52 to 55
echo_1(n + 1)                                          56
residual_1(n + 1)                                      61
Residual source: g(n) r_1(n + 1)                       62 to 65     7
Phase-1 delta register loaded                          73
First phase-1 update multiply of pass n + 1            74
====================================================== ============ ===============

The margin is the number of free slots between a delta's last step and the
load of its delta register (for the decision source, of the phase-0 and the
phase-1 register). Each delta register is loaded once per frame and is read
by the first stage of the update multiplies of its half, up to slot 25 of
frame n + 1 for phase 0 and slot 1 of frame n + 2 for phase 1, so a load
never replaces a value still in use. The schedule fits the frame with the
decision source, and no pass needs more than its 48 read slots. The formal schedule proof checks these stage counts, the loads
of both delta registers and the hold of g(n) against the RTL.

NLMS step control
-----------------

Transmit power
~~~~~~~~~~~~~~

P(n) is a leaky average of the square of the operand that the update
multiplies by delta, with leak shift L (``NLMS_LEAK``, 6 to 8). In a state
without the decision source the operand is x, and in a state with it the
operand is the filtered symbol of each tap's phase, so X(n) is the mean
square of xf_0(n - 1) and xf_1(n - 2), the two values that pass n shifts in:

.. math::

   X(n) = x(n)^2 \cdot 2^9 \quad\text{or}\quad
   X(n) = \left(xf_0(n-1)^2 + xf_1(n-2)^2\right) \gg 1, \qquad
   P(n) = P(n-1) + \left((X(n) - P(n-1)) \gg L\right)

The state in frame n chooses the form. x(n)^2 is exact in Q0.22 and the
squares of xf in Q8.22, so either X is at most 2^31, and P is zero after
reset. Because the shift rounds down, P moves toward X without passing it.
So P is never negative, never above 2^31, and reaches exactly zero while its
operand is zero. P is updated every symbol, whatever the state.

The decision source must be normalized by the power of xf. Both e(n) and xf
carry the equalizer's gain, so with P formed from x the step of the decision
update would grow with the square of that gain. With the reference tap near
4.2 (short loop) and 16.8 (medium loop), the step is then about 17 and 280
times the intended one, which makes the canceller noisy on the short loop
and unstable on the medium loop. With P formed from xf, the normalized step
of the decision update over its 768 taps is 768 mu, independent of the
equalizer, and ``NLMS_MU_TRACK`` at its reset value gives 1/32.

When the master moves from ECHO_TRAIN into DUPLEX_TRAIN, P still holds the
power of x and approaches the mean square of xf with the time constant of
the leak. A 2-PAM x gives P = 2^29 and X is at most 2^30, so the step is at
most twice its steady value in that time. On the test loops it is smaller.

The divisor is D(n) = (P(n) >> 8) + eps, a 24-bit Q1.23 value. Because P is
never negative and eps is at least 1, D is never below eps.

Leak shift range
~~~~~~~~~~~~~~~~

After a long silence P can be zero when the transmitter turns on, while the
delay line fills at once. Under the sequencer the first transmitted segment
after a silence is always 2-PAM training, so x^2 = 0.25 and X is constant. After m symbols
P = X (1 - (1 - 2^-L)^m), apart from the rounding of the shift, which stays
below 2^L LSBs. Updates resume after 384 symbols, when the delay line holds
only training symbols, so from then on the normalized step is
X / P(m) times its steady value, largest at m = 384:

===== ====================== ===============================
L     (1 - 2^-L)^384         Step over its steady value
===== ====================== ===============================
6     0.0024                 1.002
7     0.049                  1.052
8     0.222                  1.286
9     0.472                  1.894
===== ====================== ===============================

So L at most 8 keeps the step within 4/3 of its steady value. eps only
lowers the ratio, because (X + eps) / (P + eps) is at most X / P. The
reciprocal below is accurate to about 2^-20, which does not change the
figures. L is at least 6 so that P averages at least about 64 symbols. In
DATA, where x^2 varies from symbol to symbol (variance 4/45 for uniform x),
P then fluctuates by less than 8 % rms.

Reciprocal
~~~~~~~~~~

The reciprocal of D is formed with a seed table and two Newton-Raphson
steps. All values are unsigned, and every shift rounds down unless a
rounding constant is added.

============================================ ===========================================
Step                                         Result
============================================ ===========================================
Leading one                                  p, the position of the highest set bit
                                             of D (0 to 23)
Normalize                                    mn = D << (23 - p), 24 bits Q1.23, bit 23 set
Seed                                         s = SEED[mn[22:17]], 10 bits Q0.10
Step 1 product                               t1 = (mn >> 8) s, 26 bits Q1.25
Step 1 correction                            u1 = 2^26 - t1, 26 bits
Step 1 result                                y1 = (s u1 + 2^16) >> 17, 18 bits Q0.18
Step 2 product                               t2 = (mn y1) >> 11, 31 bits Q1.30
Step 2 correction                            u2 = 2^31 - t2, 31 bits
Step 2 result                                y2 = (y1 u2 + 2^27) >> 28, 21 bits Q1.20
Gain                                         G = mu y2 2^11, or mu y2 2^2 with
                                             the decision source, 48 bits
Shift                                        g = sat28((G + 2^(p-1)) >> p), or sat28(G)
                                             for p = 0
============================================ ===========================================

SEED is a generated constant table of 64 entries of 10 bits. Entry i is the
reciprocal of the middle of its interval, rounded to nearest:
SEED[i] = round(2^17 / (129 + 2i)), which runs from 1016 down to 514.

In the integer units of the registers g = mu 2^31 / D, which is
mu / (eps + P) in the formats above, with P truncated to 2^-23. With the
decision source g = mu 2^22 / D, which is mu / (2^9 eps + P) with P in units
of 2^-22. g saturates only when D is small (below about 2^19 for the largest
mu), which happens only while the canceller holds after a silence.

Step size
~~~~~~~~~

mu(n) is the step for the update that pass n + 1 writes. In ECHO_TRAIN it
comes from a gear schedule, in every other state it is ``NLMS_MU_TRACK``.
The gear counter counts the passes that wrote updates since the state last
became ECHO_TRAIN. It is cleared at the boundary into the first ECHO_TRAIN
frame, and the pass of that frame is not counted, because its error belongs
to the previous state. Gear 0
(``NLMS_MU_GEAR0``) is in force while the counter is below ``GEAR_LEN0``,
gear 1 while it is below ``GEAR_LEN0 + GEAR_LEN1``, gear 2 while it is
below ``GEAR_LEN0 + GEAR_LEN1 + GEAR_LEN2``, and gear 3 after that. A length
of zero skips its gear. mu(n) uses the counter value after pass n, and
the state in frame n decides between the gears and the tracking value. The
counter is 22 bits wide and saturates. A pass counts as having written
updates when its update conditions hold, even if APB writes replaced some
of its coefficients. Every value of the mu registers (0 to 65535) and of the
gear lengths (0 to 2^20 - 1) is allowed.

Slots
~~~~~

The pipeline starts in slot 0 of frame n with x(n). x(n)^2 takes slots 0 and
1, P(n) is written at the edge that ends slot 2, D is formed in slot 3, p
and mn in slot 4, and the seed is read in slot 5. Each multiplication then
takes two slots and each correction or rounding one: t1 in 6 and 7, u1 in 8,
s u1 in 9 and 10, y1 in 11, mn y1 in 12 and 13, t2 and u2 in 14, y1 u2 in 15
and 16, y2 in 17, mu y2 in 18 and 19, and the shift in 20. g(n) is written
at the edge that ends slot 20 and held until the edge that ends slot 20 of
frame n + 1. The error is registered in slot 34 or 40 of frame n, or in
slot 14 of frame n + 1 for the residual source's phase-1 delta, and g(n)
enters the multiplication in the slot after it (35, 41 or 15), all within
the hold. With the decision source, the squares of xf_0(n - 1) and
xf_1(n - 2) take slots 0 and 1 in place of x(n)^2, and their sum, shifted
right by one, enters the leak in slot 2. Both values are complete since
slot 31 of frame n - 1.

Work counters
-------------

The canceller counts the products that reach its accumulators and the
updates it writes back. A pass counts 16 products for each row it reads,
except the clearing pass and any pass of a pair in reset, which count none.
It counts 16 updates for each row it writes while its update conditions
hold, less one for a coefficient replaced by an APB write. So a running pass
counts 768 products, and 768 or 0 updates.

At the edge that ends slot 4 of frame n + 1, after the last write of pass n,
``EC_PROD_LAST`` and ``EC_UPD_LAST`` are loaded with the counts of pass n,
and the counts are added to ``EC_PROD_TOTAL`` and ``EC_UPD_TOTAL``, which
wrap at 2^32. At the same edge ``EC_STATUS`` is loaded with the gear of the
mu that pass n used (``GEAR``, 0 outside ECHO_TRAIN), whether pass n used the
decision source (``DECISION``) and wrote updates (``UPDATING``), and F(n)
(``TX_ON``).

The saturation counters are updated at the same edge. ``CNT_EC_COEF_SAT``
adds the saturated updates of pass n. ``CNT_EC_ACC_SAT`` adds the halves
whose estimate was rounded since the previous such edge, which are the
phase-0 half of pass n and the phase-1 half of pass n - 1, because the
phase-1 estimate of pass n is rounded only in slot 8 of frame n + 1. The
update and decision flags of pass n + 1 are taken with the phase-0 delta
load in slot 1 of frame n + 1, and the snapshot hold in slot 0.

APB access
----------

The RAM has no spare port, so coefficient accesses ride on the pass.
Window index 384q + k addresses row 24q + floor(k / 16), lane k mod 16.

A read or write is served by the first read of its row whose read slot
falls on or after the first cycle of the access phase. The access completes
in the cycle two slots after that read slot, so the access phase lasts from
3 to 50 cycles. A read returns the coefficient as read, which is the value
the filter uses in that pass. A write replaces the coefficient in that row's
write-back, three slots after it completes. That pass's filter still uses
the old value, its update of that coefficient is dropped and not counted,
and the x and xf fields are written as usual. While a snapshot of the echo
coefficients is requested but not yet in force, an access is served by the
first read of its row on or after the frame boundary at which the snapshot
comes into force.

Clearing pass and resets
------------------------

SRAM contents are undefined after power-up, so the pass of the clearing
frame treats every row it reads as zero and applies no update. It writes
zeros to every field of all 48 rows, rows 43 to 47 in slots 0 to 4 of the
following frame, before they are read. The clearing frame is frame 0 after
the global reset, and after a pair reset the first whole frame after the
request (interface specification). The clearing pass counts no products and
no updates. In the rest of the frame in which a pair reset is requested, the
pass counts nothing and whatever it writes is overwritten by the clearing
pass.

While a pair is in reset, F, P, g, both delta registers, the step
control's copies of xf_0(n - 1) and xf_1(n - 2), the gear counter, the work
counters and the saturation counters take their reset values of zero.

Reduced builds
--------------

With the parameter ``LANES`` below 16, each row holds ``LANES`` lanes, each
phase has 24 x ``LANES`` taps, a running pass counts 48 x ``LANES`` products,
and the row is 54 x ``LANES`` bits wide, which takes
ceil(54 x ``LANES`` / 32) macros. The slot plan and every pipeline
depth are unchanged, including the four reduction levels. Only 16 is a
product configuration.
