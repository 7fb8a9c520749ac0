Startup
=======

Each pair has its own sequencer in the control unit. It follows the chip's
role (``CHIP_CTRL.ROLE``), takes the pair from IDLE through training and the
coefficient export to DATA, and returns it to SILENCE when the far end is
lost. The order makes sure that each end trains its echo canceller after its
own timing has been acquired, and that only one end transmits while the
other trains its echo canceller. The registers named here are listed in the
interface specification, section "Registers of the
adaptive units".

Segments
--------

========= =============================== =============================== =========================
Segment   Master                          Slave                           Length
========= =============================== =============================== =========================
1         SILENCE                         SILENCE, then waits for onset   until quiet (below)
2         ECHO_TRAIN, preliminary         FAR_TRAIN                       ``SEQ_SEG2``
3         FAR_TRAIN                       ECHO_TRAIN, final               ``SEQ_SEG3``
4         ECHO_TRAIN, final               FAR_TRAIN                       ``SEQ_SEG4``
5         DUPLEX_TRAIN                    DUPLEX_TRAIN                    ``SEQ_SEG5``
6         DFE_EXPORT                      DFE_EXPORT                      until the marker condition
7         SWITCHOVER, then DATA           SWITCHOVER, then DATA
========= =============================== =============================== =========================

The sequencer runs while ``SEQ_CTRL.ENABLE`` is set and ``MODE.MANUAL`` is
clear. It leaves IDLE for SILENCE at the first frame boundary at which both
hold, also after a pair reset. Clearing ``ENABLE`` stops the sequencer with
the pair in its present state, where ``SEQ_COUNT`` and the quiet, export and
loss counts go on counting, a slave still arms, and ``SEQ_STATUS.SEGMENT``
keeps the segment that the pair was in. Reset the pair
to return it to IDLE before you set ``ENABLE`` again. Otherwise the sequencer
continues from that state and segment with the counts it has reached, so a
length or timeout that has passed acts at the next boundary.

The sequencer changes the state only at frame boundaries. Its decisions use
the results of symbol n, including the monitors updated at the edge that
ends slot 44 of frame n, and the new state is in force from frame n + 1. The
segment count (``SEQ_COUNT``) is 0 in the first frame of a state and
increments every frame, so a segment of length L lasts L frames.
``SEQ_STATUS.SEGMENT`` shows the segment number of the table, and 0 in IDLE,
in FAIL and in manual mode.

The slave starts segment 2 when it detects the master's signal, so its
timeline trails the master's by the one-way delay plus the detection delay.
To cover this, every adaptive loop holds during the first ``SEQ_GUARD``
symbols of ECHO_TRAIN, FAR_TRAIN and DUPLEX_TRAIN, and
``SEQ_STATUS.GUARD`` is set. ``SEQ_GUARD`` must be at least the round-trip
delay of the loop plus the onset detection delay.

The slave's timing loop and equalizer acquire in segment 2, and its echo
canceller then learns the echo at the sampling phase they have reached. You
must therefore make ``SEQ_SEG2`` long enough for the slave's loop to settle.
A phase that still moves in segment 4 no longer matches the trained
canceller, and the slave's full-duplex ERLE falls far below its training
ERLE. On the short test loop the reset value is enough and 1000 symbols are
not (``make b2b-duplex-model``).

Decisions at a frame boundary
-----------------------------

The sequencer decides a move at a frame boundary from the values held in
slot 47 of the frame that ends there. These are the flags ``HOLD_FAR``,
``FAR_ACK`` and ``FAR_MARKER``, ``RX_DATA`` as it was at the start of that
frame (so that symbol n is a receive DATA symbol), the transmitter's
``STATUS.TX_DATA`` and the monitors updated in slot 44. ``ACK_SENT`` counts
as set from the cycle of the transmitter's pulse. Every setting is used as
it is in force in the frame that ends, so a commit or a ``SEQ_CTRL`` write
that takes effect at the boundary applies from the next decision on. For
example, after ``SEQ_CTRL.ENABLE`` is written in frame k, the pair leaves
IDLE at the end of frame k + 1. A pair reset or a commit with
``MODE.MANUAL`` set at the same boundary wins over the move, and the move's
entry loads are not made.

The counts follow these rules, where symbol n is the symbol of the frame
that ends:

- A segment of length L ends at the boundary after a frame whose
  ``SEQ_COUNT`` is L - 1 or more. ``SEQ_COUNT`` counts in every mode, and it
  is 0 in the first frame after a pair reset.
- The quiet count includes symbol n. The master moves at the first boundary
  at which the count is 2 x ``SEQ_QUIET`` or more. The slave arms at the
  first boundary at which the count is ``SEQ_QUIET`` or more, and moves at
  the boundary after its first symbol with energy that follows.
- The pair fails with cause 1 at the boundary after a frame whose
  ``SEQ_COUNT`` is ``SEQ_SILENCE_TIMEOUT`` - 1 or more, unless the quiet
  count has reached the figure of its role by then.
- A far-end check is made at the boundary after the frame whose
  ``SEQ_COUNT`` is ``SEQ_GUARD`` + 2^``ED_SHIFT``, and at the boundary that
  ends the segment. It passes when symbol n has energy.
- The export count is 0 in the first frame of DFE_EXPORT and increments in
  every frame of DFE_EXPORT and SWITCHOVER. The pair fails with cause 4 at
  the boundary after a frame whose export count is
  ``SEQ_EXPORT_TIMEOUT`` - 1 or more, unless it moves to DATA there.
- The loss count includes symbol n, and the pair leaves DATA at the first
  boundary at which the count is ``SEQ_LOS_COUNT`` or more.

The guard of a frame is set when the state is ECHO_TRAIN, FAR_TRAIN or
DUPLEX_TRAIN and ``SEQ_COUNT`` is below ``SEQ_GUARD``, so no guard is given
with ``SEQ_GUARD`` at 0. ``SEQ_GUARD`` and ``RX_FFE_CTRL.START`` are taken
as they are in force in the frame before, like every other setting.

If the sequencer starts in a state that was set through ``MODE.MANUAL``, it
takes the later segment of that state for the role in force when it runs,
which is segment 4 for the master's ECHO_TRAIN and the slave's FAR_TRAIN,
and segment 3 for the master's FAR_TRAIN and the slave's ECHO_TRAIN. This
holds also when ``ROLE`` changed at the commit's boundary and when the
commit kept the pair's state.

Loops in each state
-------------------

The state in frame n decides what symbol n does. The transmitter uses the
state of frame n - 1 for x(n) (datapath specification).

============== ======================= =========== =========== =========== ========
State          Echo update source      Equalizer   Feedback    Timing      Slicer
============== ======================= =========== =========== =========== ========
IDLE           none                    holds       holds       cleared     2-PAM
SILENCE        none                    holds       holds       cleared     2-PAM
ECHO_TRAIN     residual, gear mu       holds       holds       holds       2-PAM
FAR_TRAIN      none (transmitter off)  LMS         LMS         runs        2-PAM
DUPLEX_TRAIN   decision, tracking mu   LMS         LMS         runs        2-PAM
DFE_EXPORT     decision, tracking mu   LMS         holds       runs        2-PAM, then modulo
SWITCHOVER     decision, tracking mu   LMS         holds       runs        2-PAM, then modulo
DATA           decision, tracking mu   LMS         off         runs        modulo
FAIL           none                    holds       holds       cleared     2-PAM
============== ======================= =========== =========== =========== ========

"LMS" for the equalizer and the feedback equalizer applies once the
equalizer has started (receiver specification). The echo update conditions are in the
echo canceller specification. "Modulo" is the data-mode
slicer and trellis decoder, which the receiver uses from the symbol after
the far end's marker.

Silence and onset
-----------------

In SILENCE the transmitter is silent. A symbol counts as quiet when
``MON_PWR_ED`` is below ``SEQ_ED_LEVEL``, and as a symbol with energy
otherwise. The quiet count starts at 0 when the pair enters SILENCE, counts
consecutive quiet symbols and restarts at 0 at every symbol with energy. It
is 21 bits wide and saturates.

The slave arms its onset detection when the quiet count reaches
``SEQ_QUIET``, and ``SEQ_STATUS.ONSET_WAIT`` is then set. ``ONSET_WAIT``
reads 0 while the sequencer does not run. Onset is the first
symbol with energy after that, and the slave moves to FAR_TRAIN. Its wait
for onset has no time limit. The master moves to ECHO_TRAIN when its quiet
count reaches 2 x ``SEQ_QUIET``. If the quiet count has not reached the
figure of the role by the silence timeout, the pair fails. A slave that
enters SILENCE while the master sends its segment 2 waits up to
``SEQ_SEG2`` + ``SEQ_QUIET`` for its guard, so ``SEQ_SILENCE_TIMEOUT`` must
be well above that and above 2 x ``SEQ_QUIET``, as the reset values are
(524,288 against 18,432).
``SEQ_STATUS.ENERGY`` is set while ``MON_PWR_ED`` is at or above
``SEQ_ED_LEVEL``, in every state.

Each end checks that the far end transmits in the segments in which it
must: the slave in segments 2 and 4, and the master in segments 3 and 5.
The far-end check is made twice in each of these segments, in the frame
whose ``SEQ_COUNT`` is ``SEQ_GUARD`` + 2^``ED_SHIFT`` and in the last frame
of the segment. The far end's signal arrives within ``SEQ_GUARD``, and the
added time constant of ``MON_PWR_ED`` lets the monitor rise to any level
up to 0.63 of the far-end power.

If the symbol of a check's frame is quiet, the pair goes back to SILENCE
(segment 1) instead of moving on, and starts again from its quiet count.
It raises ``IRQ_STATUS.STATE_CHANGE`` as at every move, and does not fail.
At the end of DUPLEX_TRAIN the far-end check comes before the MSE check. A
master without a far end therefore repeats segments 1 to 3 until the slave
answers or you clear ``SEQ_CTRL.ENABLE``.

Note that the echo left by the canceller adds to ``MON_PWR_ED`` in
segment 5, so the check there finds a silent slave only when the residual
of the trained canceller is below ``SEQ_ED_LEVEL``. Note also that
``MON_PWR_ED`` lags a far end that goes silent by the one-way delay plus
its decay (about 420 symbols on the short loop), so a check sees only a
far end that has been silent for longer than that.

Checks
------

At the last symbol of the final ECHO_TRAIN (segment 4 on the master,
segment 3 on the slave) the ERLE check passes when
``MON_PWR_D`` >= ``SEQ_ERLE_MIN`` x ``MON_PWR_R``, compared as exact
integers. The master's preliminary ECHO_TRAIN is not checked. At the last
symbol of DUPLEX_TRAIN the MSE check passes when ``MON_PWR_E`` <=
``SEQ_MSE_MAX``. A failed check makes the pair fail.

Export and switch-over
----------------------

When the sequencer moves the pair into DFE_EXPORT, it loads the export bank
with the feedback coefficients rounded to the precoder format,
sat16((b_k + 2^7) >> 8), clears the flags ``HOLD_FAR``, ``FAR_ACK``,
``FAR_MARKER`` and ``ACK_SENT``, and the feedback equalizer holds from then
on. ``ACK_SENT`` is also cleared when the pair enters DFE_EXPORT in manual
mode. The transmitter repeats export frames, and their acknowledge bit is
``HOLD_FAR``, taken as the datapath specification describes. ``ACK_SENT`` is
set at the end of the frame in which the last symbol of an export frame with
the acknowledge set is sent.
The receiver sets ``HOLD_FAR``, ``FAR_ACK`` and ``FAR_MARKER`` (receiver
specification).

The pair moves to SWITCHOVER when ``HOLD_FAR`` and ``ACK_SENT`` are set and
either ``FAR_ACK`` or ``FAR_MARKER`` is set. The far end's marker counts as
its acknowledge, because an end sends its marker only while it holds the
other end's coefficients. So one lost frame or one lost acknowledge cannot
lock a pair out of DATA. At the boundary into SWITCHOVER the precoder's
active bank is loaded from its staging bank. The transmitter finishes the
frame in progress, sends the marker and then sends DATA symbols.

The receiver enters data mode with the symbol after the far end's marker,
whether the pair is still in DFE_EXPORT or already in SWITCHOVER, and
``SEQ_STATUS.RX_DATA`` shows it. After the far end's marker, ``RX_DATA``
reads set from slot 42 of the frame in which ``FAR_MARKER`` is set. The pair
moves to DATA at the frame boundary after its transmitter sends DATA
symbols and its receiver is in data mode. Neither end needs to know the
loop delay for this. If the pair has not reached DATA when
``SEQ_EXPORT_TIMEOUT`` symbols have passed since it entered DFE_EXPORT, it
fails.

The marker is sent once, so an end that misses it (more than 16 bit errors
in its 128 bits, receiver specification) never enters data mode. That end
stays in SWITCHOVER, where it sends its own marker and then DATA symbols as
usual. At the export timeout it moves to FAIL with cause 4 and raises
``IRQ_STATUS.FAIL``, and it is silent from then on. An end that is still in
DFE_EXPORT, because it has no acknowledge, goes on sending export frames
and fails in the same way.
The far end has found this end's marker and is in DATA, where it decodes
this end's DATA symbols until the silence begins. Its loss detector then
declares the far-end signal lost, raises ``IRQ_STATUS.SIGNAL_LOST`` and
moves it to SILENCE, where it waits for onset. The failed end stays in
FAIL until you reset it with ``PAIR_CMD.RESET``, after which both ends
come back through the segments above, as after any loss.

Data symbols and rate changes
-----------------------------

``TX_DATA_INDEX`` holds the index of the next transmit DATA symbol
(datapath specification). ``RX_DATA_INDEX`` holds the index of the next
receive DATA symbol. It is zero outside data mode, increments at the edge
that ends slot 39 of every frame in data mode, and wraps at 2^32. Because
both count from the marker, transmit DATA symbol s at one end is receive
DATA symbol s at the other.

The rate of transmit DATA symbol s is the active ``RATE.TX_BITS`` for that
symbol, and the rate of receive DATA symbol s is the active
``RATE.RX_BITS`` for that symbol. ``PAIR_CMD.COMMIT_AT_INDEX`` changes each
at the symbol with index ``COMMIT_INDEX`` (interface specification). When
firmware commits the same index on the transmitter and on the far receiver,
both switch on exactly the same symbol, and the receiver carries each
symbol's rate through the traceback. The first good export frame loads
``RATE.RX_BITS`` with the rate that the far end plans for DATA.

Monitors
--------

The monitors keep leaky powers, updated at the edge that ends slot 44 of
every frame and zero after reset:

================== ========================== ==============
Register           Value v                    Leak shift K
================== ========================== ==============
``MON_PWR_D``      dg_0(n)                    ``MON_SHIFT``
``MON_PWR_R``      residual_0(n)              ``MON_SHIFT``
``MON_PWR_E``      e(n)                       ``MON_SHIFT``
``MON_PWR_ED``     residual_0(n)              ``ED_SHIFT``
================== ========================== ==============

Each power is a 32-bit unsigned Q2.30 value, updated as
PWR + ((V - PWR) >> K) with a rounding-down shift. V is min(v^2 >> 6,
2^32 - 1) for the Q1.18 values and e(n)^2 for the error. So
``MON_PWR_E`` / 2^30 is the mean square slicer error, and during echo
training the ratio ``MON_PWR_D`` / ``MON_PWR_R`` is the ERLE.

The monitors take the phase-0 values dg_0(n) and residual_0(n) given up to
slot 39 of frame n and the error e(n) given in slot 40. A value that is not
given in a frame counts as zero.

``MON_PM_GROWTH`` is a 24-bit leaky average of the growth of the best path
metric (receiver specification) in units of 2^-8, updated as
A + ((growth x 2^8 - A) >> ``MON_SHIFT``) in data mode and cleared in the
first frame in data mode, which after the far end's marker is the marker's
own frame. The decision unit gives the growth of symbol n in
slot 45 of frame n, after the update of that frame, so the update in frame n
takes the growth of symbol n - 1. A frame counts as in data mode when
``RX_DATA`` is set in slot 44. In the first such frame no growth has been
given and the average is zero, and outside data mode it holds.

Snapshots
---------

A snapshot gives a coherent read-out of the echo coefficients, the
equalizer or the feedback equalizer, in any combination chosen by
``SNAP_SEL`` when ``PAIR_CMD.SNAP_REQ`` is written. From the next frame
boundary no update of a selected set is written, and
``STATUS.SNAP_IN_FORCE`` is set. Every value of a held set is then the value
after the last update written before that boundary (for the echo
coefficients, the pass of the previous frame, whose last rows are written in
slots 0 to 4). A read of a selected set that is issued while the snapshot is
requested but not yet in force waits until it is in force.
``PAIR_CMD.SNAP_RELEASE`` ends the hold at the next frame boundary, where
``SNAP_IN_FORCE`` clears. A release written while a request waits cancels
the request. A request or release written in slot 47 takes effect at the
boundary that ends that slot. Every access to the echo window waits while
an echo snapshot is requested, as the echo canceller specification gives
it, and only reads wait for the equalizer and feedback sets. The requests that can meet a snapshot are in the
interface specification.

Loss of the far-end signal
--------------------------

In DATA the loss count counts consecutive symbols in which ``MON_PWR_ED`` is
below ``SEQ_ED_LEVEL`` or ``MON_PM_GROWTH`` is above ``SEQ_LOS_METRIC``. It
starts at 0 when the pair enters DATA. When
it reaches ``SEQ_LOS_COUNT``, the pair raises ``IRQ_STATUS.SIGNAL_LOST``,
increments ``CNT_SIGNAL_LOST`` and moves to SILENCE. Its transmitter goes
silent, its timing loop clears and its receiver leaves data mode. From there
the pair trains again as from segment 1, under the rule of section Return to
SILENCE.

Lost power covers a far end that was reset or failed, because such an end
goes silent. Path-metric growth covers a far end that went back to training
while this end was in DATA, because its 2-PAM signal cannot be decoded. In
both cases this end's own silence lets the far end detect the loss in turn,
and both ends meet again in segment 1.

When the pair is the timing reference of a slave chip, leaving DATA this way
makes it unusable as the reference, and the reference moves as described
under ``CHIP_CTRL`` in the interface specification.

Return to SILENCE
-----------------

A pair enters SILENCE when it leaves IDLE (after ``SEQ_CTRL.ENABLE`` is set
and after a pair reset, which is also the way out of FAIL), when it loses
the far-end signal in DATA, and when a far-end check finds no far end. The same rule brings both ends
back in step after each of these, and after a far end that failed, which
goes silent like a far end that was reset.

The rule has two parts, both built on the quiet count:

- The slave arms its onset only after the master has been quiet for a guard
  G = ``SEQ_QUIET``, counted from the slave's own entry to SILENCE. G must
  be longer than the master's detection time plus a round trip, so a master
  that is still in DATA or training when the slave enters SILENCE is seen,
  or has gone silent, before the slave arms.
- The master stays silent until the slave has been quiet for M = 2 x
  ``SEQ_QUIET``. M must be at least the slave's detection time plus G plus
  a round trip, so the master's first ECHO_TRAIN reaches a slave that has
  armed. With G chosen as below this holds for M = 2G.

The rule matches the slave to the start of the master's segment 2. A slave
that takes a later symbol as its onset, because the line was connected or
restored in the middle of the master's segment 2, is caught by the far-end
checks. Its segment 2 then ends in the master's silent segment 3, so the
slave goes back to SILENCE, the master's segment 3 gets no answer, and both
ends start again under the rule.

The detection time D of an end is the time from the far end's silence at
its own transmitter to this end's move into SILENCE. In DATA it is the
one-way delay plus ``SEQ_LOS_COUNT`` plus the shorter of two times. By
power, it is the decay of ``MON_PWR_ED`` from the far-end power P to
``SEQ_ED_LEVEL`` over the residual Rf that remains,
2^``ED_SHIFT`` x ln((P - Rf) / (``SEQ_ED_LEVEL`` - Rf)) symbols, which has
no bound when Rf is at or above the level. By the path-metric monitor, it
is the rise of ``MON_PM_GROWTH`` past ``SEQ_LOS_METRIC``. Where you cannot
tell which path works on a loop, take the longer time. With the shortened
echo training of the back-to-back tests and the level at 0x00010000, only
the second path works, and D was 970 to 1,071 symbols with
``SEQ_LOS_COUNT`` at 64. With the level at 0x00100000 the first path works,
and D was 247 to 258 symbols (``b2b_los_master`` and ``b2b_los_slave``,
``make test``). An end in SILENCE or in IDLE is already silent, and its
detection time is 0. With the round trip T, you must set

  ``SEQ_QUIET`` >= D + T

for the loop with the largest D + T. For the reset values on the short test
loop, with P = 0x00680000 in DATA (measured in ``b2b_los_master`` by
``make test``) and T = 66 symbols (the one-way delay is 33 symbols), D is
33 + 386 + 256 = 675 symbols by power, with Rf far below the level. The
reset value of ``SEQ_QUIET`` (2048) covers D + T = 741 symbols with a
margin of 1,307 symbols, and M = 4096 covers D + G + T = 2789 symbols. Because a weaker far end decays faster, the other
test loops need less.

``SEQ_GUARD`` must cover the onset detection and a round trip as before,
because the far end's segment starts that much later at this end than its
own. Each segment in which a far-end check is made should be longer than
``SEQ_GUARD`` + 2^``ED_SHIFT``, so that the check is made twice.

The cases below follow from the rule. A reset end restarts early when it
leaves IDLE at once, because ``SEQ_CTRL.ENABLE`` stays set through the
reset, and late when you clear ``SEQ_CTRL.ENABLE`` before the reset and set
it again after the far end has gone through its own SILENCE.

======================== ==============================================================
Case                     Course
======================== ==============================================================
Master reset in DATA,    The master is silent from the reset. The slave leaves DATA
early restart            after D, arms G later and waits. The master's quiet count
                         starts once the slave's silence reaches it and fills to M,
                         so its ECHO_TRAIN finds the slave armed.
Master reset in DATA,    As above, but the slave waits for onset until the master
late restart             leaves IDLE. The master then needs M quiet symbols, which
                         the silent slave gives at once.
Slave reset in DATA,     The slave is silent from the reset and counts its guard.
early restart            The master leaves DATA after D, so the slave's quiet count
                         restarts at most D + T after its entry and it arms G later.
                         The master's quiet count fills to M after the slave's
                         silence reaches it, so it starts after the slave arms.
Slave reset in DATA,     The master leaves DATA after D, waits M and runs segment 2
late restart             with no slave. Its first far-end check in segment 3 finds
                         the line quiet, and it retries from SILENCE. A slave that enters SILENCE during a
                         master's ECHO_TRAIN starts its guard only in the master's
                         silence, and the master's next segment 2 is its onset.
One-way dropout in DATA  The end that loses the signal leaves DATA after D and goes
                         silent, and the other end loses it in turn. If the slave
                         loses first, the master's signal may return while the
                         slave counts its guard. The master leaves DATA within D + T
                         of the slave's entry, which is shorter than G, so the
                         slave arms only on the master's silence and never takes
                         running DATA as its onset.
======================== ==============================================================

Energy-detect level
-------------------

``SEQ_ED_LEVEL`` must lie below the far-end power on every loop and above
the residual that remains when the far end is silent. That residual is
noise and NEXT in SILENCE, and in DATA also the echo left by the canceller.
The reset value, 0x00004000, was chosen from the powers of the test loops
in the table below. The far-end power of the short loop was measured in
``b2b_los_master`` (``make test``), and the other loops are scaled from it
by their received power for the same transmit sequence, computed from the
test loop tables with the ``RX_GAIN`` of each loop. The residual in the
last column was measured on the short loop with the shortened echo
training of the back-to-back tests (6.5 to 6.8 dB of ERLE).

========= ================= ================= =========================
Loop      Far-end power     Echo power        Residual, short training
========= ================= ================= =========================
Short     0x00680000        0x00057000        0x00012000 to 0x00040000
Medium    0x00069000        0x00057000        not measured
Reach     0x0002D000        0x00057000        not measured
Long      0x0000E300        0x0015D000        not measured
========= ================= ================= =========================

The reset value lies 5.5 dB below the far-end power of the long loop. With
the 55 dB ERLE of the specification's echo training, the echo left in DATA
is below 0x00000010 on every loop, far below the level.

If you shorten the echo training, the echo left in DATA can exceed the
reset value, and a far end that goes silent in DATA is then found only by
the path-metric monitor. Set the level from what the pair measures:

#. In the pair's last FAR_TRAIN (segment 3 on the master, segment 4 on the
   slave), once ``SEQ_COUNT`` is at least ``SEQ_GUARD`` + 4 x
   2^``ED_SHIFT`` and before the segment ends, read ``MON_PWR_ED`` as the
   far-end power P. Do not read it after the segment, because it decays
   with a time constant of 2^``ED_SHIFT`` symbols once the far end stops.
#. In the final ECHO_TRAIN, within the last 2^``ED_SHIFT`` symbols of the
   segment, read ``MON_PWR_R`` as the residual R.
#. Write the larger of the reset value and the smaller of sqrt(P x R) and
   P / 2 to ``SEQ_ED_LEVEL``, and commit it before the pair reaches DATA.

When R is P / 2 or more, no level finds a lost far end in DATA by its
power. The path-metric monitor must then find it, and D in section Return
to SILENCE is the path-metric time.

Failure
-------

A failure moves the pair to FAIL at the next frame boundary and raises
``IRQ_STATUS.FAIL``. ``SEQ_STATUS.FAIL_CAUSE`` records the reason until
the next pair reset:

===== =====================================================
Value Cause
===== =====================================================
0     none
1     not quiet within ``SEQ_SILENCE_TIMEOUT``
2     ERLE check
3     MSE check
4     DATA not reached within ``SEQ_EXPORT_TIMEOUT``
===== =====================================================

The pair stays in FAIL, silent, until a pair reset or a manual state.

Manual mode
-----------

With ``MODE.MANUAL`` set, the state is ``MODE.STATE`` from each commit, and
the sequencer's own transitions, checks, timeouts, loss detection and entry
loads (export bank, precoder) stop. The loops of each state, the guards, the
export-frame receiver and the data mode work as above, and the receiver is
also in data mode whenever the state is DATA.
