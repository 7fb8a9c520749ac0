Datapath
========

This specification gives the arithmetic of every unit as the fixed-point C
model computes it. The RTL is bit-exact with the model at every symbol. All
arithmetic is two's complement. "Round" means add half an LSB of the result
and shift right arithmetically (round half up). "Saturate to *w* bits" means
clamp to the range of a *w*-bit two's-complement number. "Wrap to *w* bits"
means keep the low *w* bits.

Formats
-------

================================= ============== ==========================================
Quantity                          Format         Note
================================= ============== ==========================================
Transmit symbol x(n), a(n), v(n)  12 bits, Q0.11 range [-1, 1)
DAC and ADC samples               16 bits, Q0.15 full scale [-1, 1)
Shaper coefficient h              16 bits, Q1.14
Precoder and export coefficient   16 bits, Q2.13 range [-4, 4)
Echo coefficient                  26 bits, Q2.23 see the echo specification
Echo lane accumulator             40 bits        saturating
Phase word                        16 bits        unsigned, 65536 is one symbol period
Payload beat                      6 bits         low *b* bits used
================================= ============== ==========================================

Frame slot plan
---------------

Every per-symbol event happens at a fixed slot of the 48-slot frame. The
transmit and converter events are:

===================================== ===================== ============================
Event                                 Slots                 Frame
===================================== ===================== ============================
Transmit beat window                  0 to 31               n - 1, for symbol n
Precoder products                     0 to 31               n - 1
Beat taken, scrambled, coded, mapped  32                    n - 1
x(n) ready                            before 47             n - 1
x(n) current (shaper, echo, NLMS)     0 to 47               n
Shaper products                       0 to 23               n
Shaper samples written to DAC FIFO    28, 29, 30, 31        n, phases 0, 1, 2, 3
ADC FIFO drain, d_1(n)                8                     n
ADC FIFO drain, d_0(n)                20                    n
===================================== ===================== ============================

The slots of the echo canceller, NLMS and receiver are given in their own
sections.

Converter FIFOs
---------------

Each pair has a DAC FIFO and an ADC FIFO of eight samples each. They
decouple the converter strobes from the frame. Samples are paired with
symbols by their count, never by their arrival time.

DAC FIFO
~~~~~~~~

The shaper writes the four samples of symbol n in slots 28 to 31 of frame n,
phase 0 first. The FIFO starts when it first holds four samples, which is at
the edge that ends slot 31 of the first frame in which the pair runs after a
reset (frame 1 after the global reset). From the next
cycle on, each DAC strobe reads one sample, which the DAC port shows from
the cycle after the strobe. Before the start the port drives zero and
strobes read nothing.

After the start, a strobe that finds the FIFO empty drives zero, raises the
DAC underflow event and adds one to a discard count. While the discard count
is not zero, each sample the shaper writes decrements it and is discarded.
So after an underflow every later sample appears at the same strobe count as
without it. The discard count saturates at 15. A write that finds the FIFO
full is discarded and raises the DAC underflow event. It cannot happen under
the operating conditions. In a cycle with both a strobe and a shaper write,
the strobe reads first.

ADC FIFO
~~~~~~~~

A strobe writes its sample in the strobe cycle. The FIFO starts at the
first frame boundary at which it holds at least four samples. A sample whose
strobe is in slot 47 counts at the boundary that ends that slot. From that
frame on, it is read in slots 8 and 20 of every frame. The sample read in
slot 8 of frame n is d_1(n), and the sample read in slot 20 is d_0(n), the
newer of the two.

In every cycle the FIFO acts in this order:

1. A read in a drain slot takes the oldest sample. If the FIFO is empty,
   zero is used, the ADC underflow event is raised, and one is added to the
   discard count.
2. If the zero count is not zero and there is room, a zero is written and
   the zero count decrements.
3. A strobe's sample is discarded if the discard count is not zero, which
   decrements it. Otherwise it is written if the zero count is zero and
   there is room. Otherwise it is dropped, the ADC overflow event is raised,
   and one is added to the zero count.

Both counts saturate at 15. So one missing or dropped sample spoils one
sample of the sequence and leaves every later sample at its place. While the
pair is in reset the FIFO is empty, both counts are zero, the FIFO is not
started, and strobes are ignored without an event.

Transmitter
-----------

The transmitter forms x(n) during frame n - 1. What it sends depends on the
pair's state in frame n - 1:

================================== =========================================
State                              Symbol x(n)
================================== =========================================
IDLE, SILENCE, FAR_TRAIN, FAIL     0
ECHO_TRAIN, DUPLEX_TRAIN           2-PAM training symbol
DFE_EXPORT                         2-PAM export frames
SWITCHOVER                         ends the export frame, sends the marker,
                                   then DATA symbols
DATA                               precoded M-PAM DATA symbol
================================== =========================================

Every transmitted symbol, whatever the state, is shifted into the precoder
delay line, so that the first precoded symbols also cancel the intersymbol
interference of the last training symbols.

Role polynomials
~~~~~~~~~~~~~~~~

The master and the slave use different polynomials, so that the two ends
never send correlated sequences. The role is ``CHIP_CTRL.ROLE``.

============================= ================================== ==================================
Sequence                      Master                             Slave
============================= ================================== ==================================
Training and export, 15 bits  s(n) = e(n) ^ s(n-14) ^ s(n-15)    s(n) = e(n) ^ s(n-11) ^ s(n-15)
DATA scrambler, 23 bits       c(k) = d(k) ^ c(k-18) ^ c(k-23)    c(k) = d(k) ^ c(k-5) ^ c(k-23)
============================= ================================== ==================================

Both are self-synchronizing, so the far end recovers e(n) and d(k) without
knowing the state.

Training and export symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The training generator holds the last 15 bits s(n-1) to s(n-15). Its reset
value is all ones. It advances once for every 2-PAM symbol (training, export
frame and marker) and holds otherwise. The symbol is +0.5 (``0x400``) for
s(n) = 1 and -0.5 (``0xC00``) for s(n) = 0.

In training e(n) = 0, so the generator runs as a maximum-length sequence of
period 32767. In DFE_EXPORT e(n) is the bit stream of export frames, sent
back to back. Each frame is sent most significant bit first in this order:

====================== ====== ====================================================
Field                  Bits   Content
====================== ====== ====================================================
Sync word              32     ``0x1ACFFC1D``
Header                 8      bits 7:5 transmit bits per symbol planned for DATA,
                              bit 4 acknowledge, bits 3:0 zero
Coefficients           1024   export bank taps 1 to 64, 16 bits each
CRC                    16     over header and coefficients
====================== ====== ====================================================

A frame is 1080 symbols. The CRC uses the polynomial x^16 + x^12 + x^5 + 1,
starts at ``0xFFFF``, takes the bits in the order sent, and is sent without
a final inversion. The header takes the active ``RATE.TX_BITS`` and
``HOLD_FAR`` as they are in slot 32 of the frame in which the symbol of the
first sync bit is formed. Each coefficient bit is read from the export bank
when its symbol is formed. The first frame starts with the first symbol of
DFE_EXPORT, and every entry into DFE_EXPORT starts a new frame. The export
bank refuses writes while the pair is in DFE_EXPORT, and in SWITCHOVER
through slot 47 of the frame that forms the last symbol of the export frame
in progress.

The marker is 128 symbols with e(n) = 1. In SWITCHOVER the transmitter
finishes the export frame in progress, sends the marker, and sends DATA
symbols from the next symbol on. If SWITCHOVER is entered from a state other
than DFE_EXPORT, or when the last symbol of a frame has just been formed,
the marker starts at once. The first DATA symbol after the marker is
transmit DATA symbol 0.

DATA symbols
~~~~~~~~~~~~

The transmit rate *b* (3 to 6 bits) is the active ``RATE.TX_BITS`` for the
symbol, and M = 2^(b+1). A DATA symbol is formed in four steps.

1. Take the payload beat for the symbol, or *b* zero bits on an underrun.
   Bit 0 is d(k), bit 1 is d(k+1), and so on up to bit *b* - 1.
2. Scramble the *b* bits in that order with the DATA scrambler, giving
   c(0) to c(b-1) for the symbol. The scrambler state is reset to all ones
   whenever the transmitter is not sending DATA symbols.
3. Encode c(0) with the trellis encoder. The encoder state s3 s2 s1 s0 is
   zero whenever the transmitter is not sending DATA symbols. With input
   u = c(0), the encoder gives z1 = u and z0 = s0, then moves to

   - s0' = s1 ^ s0
   - s1' = s2 ^ u
   - s2' = s3
   - s3' = s0

   This is the 16-state systematic feedback code with parity-check
   polynomials h0 = 23 and h1 = 04 (octal).
4. Map the level index i = {c(b-1) ... c(1), z1, z0}, a (b+1)-bit unsigned
   number, to a(n) = (2i + 1 - M) * 2^(10-b). The two low bits of i select
   the subset, and the subsets are four-way interleaved, which is the set
   partition of M-PAM.

The transmit DATA symbol counter is zero while the transmitter forms no
DATA symbols, and counts the DATA symbols formed in each run of them, so it
always holds the index that the next DATA symbol will get. It is readable as
``TX_DATA_INDEX`` and wraps at 2^32.

Precoder
~~~~~~~~

In DATA the transmitter sends the Tomlinson-Harashima precoded symbol

.. math::

   v(n) = a(n) \cdot 2^{13} - \sum_{k=1}^{64} b_k\, x(n-k)

computed exactly with b_k the 16-bit active precoder taps and x(n-k) the
12-bit transmitted symbols. Then x(n) is v(n) rounded to Q0.11, that is
(v(n) + 2^12) >> 13, wrapped to 12 bits. The wrap is the modulo-2
reduction. A rounded value of exactly +1.0 becomes -1.0, and -1.0 stays
-1.0.

The active bank is loaded from the staging bank at the frame boundary after
``PAIR_CMD.PRE_LOAD`` and, later, by the sequencer at switch-over. Both
banks reset to zero.

Shaper
------

The shaper is a four-phase polyphase interpolator with 24 taps per phase and
two banks of 96 coefficients. In frame n it forms the four DAC samples of
symbol n,

.. math::

   y_p(n) = \mathrm{sat}_{16}\left(\left(\sum_{k=0}^{23} h[4k + p]\, x(n-k) + 2^9\right) \gg 10\right), \quad p = 0 \ldots 3

with h the coefficients of the bank in use for frame n and x(n-k) the
12-bit transmitted symbols (x(n) itself included). Sample p = 0 is sent
first.

Bank swap. A ``PAIR_CMD.SHP_SWAP`` write that completes in any slot of frame
n, slot 47 included, changes the bank in use at the boundary between frame n
and frame n + 1, so every sample of frame n + 1 uses the new bank and every
sample of frame n the old one. Several swap requests in one frame change the
bank once. Bank 0 is in use after reset. Both banks reset to zero. A write
to the bank in use in the present frame completes with an error and has no
effect. A write to the other bank is always accepted, and a swap requested
in the same frame then uses the written value.
