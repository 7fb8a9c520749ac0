Interface
=========

Musanze-EC is the DSP of a four-pair, full-duplex copper transceiver. This
document specifies everything that you can see at the ports and in the
registers of ``mz_top``. The datapath arithmetic behind these ports is given
in the datapath specification, the startup behaviour in
the startup specification.

Clock, reset and frame
----------------------

The block runs on one clock, ``clk_i``, at 96 MHz. The symbol rate is
2.0 Mbaud, so one symbol period is 48 clock cycles. These 48 cycles form a
frame, and each cycle of a frame is called a slot (0 to 47).

``rst_ni`` is an active-low asynchronous reset. It is asserted
asynchronously and must be released synchronously to ``clk_i`` by the
integrator's reset synchronizer. While ``rst_ni`` is low the frame timer
holds slot 0. It advances by one slot at every rising edge of ``clk_i`` at
which ``rst_ni`` is high, so the cycle after the first such edge is slot 1.
The testbench relies on this rule to know the slot of every cycle. A frame
boundary is the rising edge at which the slot goes from 47 to 0. Work that
is said to happen in slot *t* happens in the cycle during which the frame
timer shows *t*, and its result is visible after the rising edge that ends
that cycle.

Symbol *n* is the symbol transmitted and received in frame *n*. Frame 0 is
the frame that starts when ``rst_ni`` is released.

Parameters
----------

=============== ======= ===================================================
Parameter       Default Meaning
=============== ======= ===================================================
``NUM_PAIRS``   4       Number of pairs (1 to 4). Only 4 is a product
                        configuration. Smaller values are used for layout.
``LANES``       16      Echo-canceller lanes per half frame (taps per phase
                        is 24 x ``LANES``). Only 16 is a product
                        configuration.
=============== ======= ===================================================

Ports
-----

Per-pair ports are packed arrays indexed by pair, for example
``dac_data_o[p]`` for pair *p*.

=========================== ====== ======================= ==============================================
Port                        Dir    Width                   Description
=========================== ====== ======================= ==============================================
``clk_i``                   in     1                       96 MHz clock
``rst_ni``                  in     1                       Asynchronous reset, active low
``apb_psel_i``              in     1                       APB4 select
``apb_penable_i``           in     1                       APB4 enable
``apb_pwrite_i``            in     1                       APB4 write
``apb_paddr_i``             in     16                      APB4 byte address
``apb_pwdata_i``            in     32                      APB4 write data
``apb_pstrb_i``             in     4                       APB4 write strobes
``apb_pprot_i``             in     3                       APB4 protection (ignored)
``apb_prdata_o``            out    32                      APB4 read data
``apb_pready_o``            out    1                       APB4 ready
``apb_pslverr_o``           out    1                       APB4 error
``irq_o``                   out    1                       Interrupt, active high, level
``dac_strobe_i``            in     NUM_PAIRS               DAC sample strobe, one cycle per sample
``dac_data_o``              out    NUM_PAIRS x 16          DAC sample, two's complement
``adc_strobe_i``            in     NUM_PAIRS               ADC sample strobe, one cycle per sample
``adc_data_i``              in     NUM_PAIRS x 16          ADC sample, two's complement
``pll_phase_o``             out    NUM_PAIRS x 16          Sampling phase word to the external PLL
``pll_ref_pair_o``          out    2                       Pair whose phase word disciplines the PLL
``pll_ref_hold_o``          out    1                       PLL must hold its frequency
``tx_payload_valid_i``      in     NUM_PAIRS               Transmit beat valid
``tx_payload_data_i``       in     NUM_PAIRS x 6           Transmit beat
``tx_payload_ready_o``      out    NUM_PAIRS               Transmit beat ready
``tx_payload_bits_o``       out    NUM_PAIRS x 3           Bits the beat offered now must carry
``rx_payload_valid_o``      out    NUM_PAIRS               Receive beat valid
``rx_payload_data_o``       out    NUM_PAIRS x 6           Receive beat
``rx_payload_bits_o``       out    NUM_PAIRS x 3           Bits the receive beat carries
``rx_payload_ready_i``      in     NUM_PAIRS               Receive beat ready
=========================== ====== ======================= ==============================================

Every input is sampled at the rising edge of ``clk_i``. Every output is
driven from a flop, except ``apb_prdata_o``, ``apb_pready_o`` and
``apb_pslverr_o``, which are decoded from flops within the access cycle and
have no path from an input port.

Converter ports
~~~~~~~~~~~~~~~

The DAC of each pair runs at four samples per symbol and the ADC at two. Each
converter pulses its strobe for one cycle per sample. The strobes come from
the external sampling PLL, which is frequency-locked to ``clk_i``, so a DAC
strobe arrives every 12 cycles and an ADC strobe every 24 cycles, each with
up to one cycle of jitter and at any offset to the frame. The ADC phase also
moves with ``pll_phase_o``.

DAC. After each DAC strobe, ``dac_data_o[p]`` shows the next sample from
the pair's DAC FIFO, from the cycle after the strobe until the cycle after
the next strobe. Until the DAC FIFO first holds four samples after a reset,
strobes are ignored and the port drives zero. If the FIFO is empty at a
strobe after that, the port drives zero for that sample, the DAC underflow
error is raised, and the next sample the shaper writes is discarded, so
every later sample keeps its place in the sequence.

ADC. In a cycle with ``adc_strobe_i[p]`` high, ``adc_data_i[p]`` is written
to the pair's ADC FIFO. If the FIFO has no room, the sample is dropped, the
ADC overflow error is raised, and a zero takes its place in the sequence as
soon as there is room. While the pair is in reset, strobes are dropped
without an error.

Phase word. ``pll_phase_o[p]`` is unsigned, and 65536 is one symbol period.
It moves the ADC sampling instant of pair *p* later as it increases, and
wraps. It is zero after reset and while the pair's timing loop is cleared
(IDLE, SILENCE and FAIL), and keeps its value while the loop holds.

Timing reference. On a slave chip the external PLL derives ``clk_i`` and
every converter clock from the phase word of one pair, shown on
``pll_ref_pair_o``. The chip assumes the following of the PLL:

- While ``pll_ref_hold_o`` is low, its frequency follows the reference
  pair's phase word. A word that keeps increasing lowers the frequency until
  the word stops moving, so the word's level sets the frequency.
- While ``pll_ref_hold_o`` is high, it holds its present frequency and
  ignores every phase word.
- When ``pll_ref_pair_o`` changes or ``pll_ref_hold_o`` falls, it takes the
  reference word from its present value, so that neither its phase nor its
  frequency steps. Only when the slave's first reference becomes usable does
  it steer the reference word towards half a symbol (32768), to keep the
  words of the chip away from their wrap.
- Its gain keeps the reference pair's loop stable. The design is verified
  with the first-order PLL of the receiver specification, section Clock
  offset back to back, whose time constant is 1,024 symbols, and that
  section gives the condition for stability.
- Every pair, the reference included, samples its ADC at the PLL's instant
  plus its own phase word, and every DAC sample leaves at the PLL's instant.

Only the reference pair runs its loop integrator (receiver specification,
section Timing recovery). The slave must track an offset between the two
ends' clocks of up to 100 ppm. A master chip runs from its own clock, and
``pll_ref_pair_o`` shows ``REF_PAIR`` there. The rules for moving the
reference are given under the ``CHIP_CTRL`` register.

Payload ports
~~~~~~~~~~~~~

Each pair carries one payload beat per symbol in the DATA state. A beat
carries 3 to 6 bits in its low bits, and the number of bits is shown beside
it, so that a rate change never loses or invents a bit.

Transmit. When symbol *n* is a transmit DATA symbol, ``tx_payload_ready_o[p]``
is high from slot 0 of frame *n* - 1 until a beat is accepted or slot 31
ends, whichever comes first, and low for the rest of the frame. A beat is accepted in a cycle with both valid
and ready high. That beat is sent in symbol *n*. While ready is high,
``tx_payload_bits_o[p]`` shows the bits per symbol *b* in force for symbol
*n* (3 to 6), and the source must put exactly *b* bits in the low bits of
the beat. Higher bits are ignored. If no beat has been accepted when slot 31
ends, symbol *n* carries *b* zero bits and the transmit underrun counter
increments. ``tx_payload_bits_o[p]`` is zero while ready is low. Ready stays low for
every other symbol (training, export, marker and silence) and while the pair
is in reset. Transmit DATA symbols are sent in DATA and, after the marker,
in SWITCHOVER.

Receive. ``rx_payload_valid_o[p]`` is high while the pair's 16-beat receive
FIFO holds a beat, and a beat leaves in each cycle with valid and ready
high. ``rx_payload_bits_o[p]`` gives the number of bits in that beat, which
is the receive rate of the symbol it came from. A decoded beat that finds
the FIFO full is dropped and the receive overrun counter increments. Valid
is low while the pair is in reset, and the FIFO is emptied by a pair reset.

APB4 port
~~~~~~~~~

The port is an APB4 slave with 32-bit data and a 16-bit byte address.
``apb_paddr_i[1:0]`` must be zero. The protection bits are ignored.

Register accesses and accesses to the shaper, precoder, export, DFE and FFE
coefficient windows complete in the first cycle of the access phase (no
wait states). A write takes effect at the rising edge that ends the cycle in
which it completes, and a read returns the value held in that cycle. Accesses to the echo-canceller coefficient window and reads of
a snapshot set wait as described under "Requests that meet".

An access completes with ``apb_pslverr_o`` high, and has no effect, when:

- its address is not mapped, or ``apb_paddr_i[1:0]`` is not zero
- it writes a read-only register
- it writes with ``apb_pstrb_i`` other than all ones
- it writes a value out of a field's stated range
- it writes the shaper bank in use in the present frame
- it writes the export bank while the pair's transmitter forms export symbols
- it accesses a coefficient window of a pair in reset

A read that completes with an error returns zero.

Interrupt
~~~~~~~~~

``irq_o`` is high while any pair has a bit set in both its ``IRQ_STATUS``
and ``IRQ_ENABLE`` registers. It is driven from a flop, so it follows the
registers one cycle later.

Register map
------------

The global registers start at address ``0x0000``. The registers of pair *p*
start at ``0x2000 * (p + 1)``. Addresses inside a pair's window are given as
offsets. Unlisted addresses are not mapped. Bits outside every field are
ignored on writes and read as zero. A range is checked on its own field.

Access types: RW (read and write), RO (read only), W1C (write one to clear),
CMD (write one to request, reads return the pending flags).

Every RW register of a pair marked "staged" is held twice. A write goes to
the staged copy, and a read returns it. The datapath uses the active copy,
which is loaded from the staged copy by a commit (``PAIR_CMD``).

Global registers
~~~~~~~~~~~~~~~~

=========== ================ ====== ===========================================
Address     Name             Access Description
=========== ================ ====== ===========================================
``0x0000``  ``ID``           RO     ``0x4D5A4543``
``0x0004``  ``VERSION``      RO     ``0x00010000``
``0x0008``  ``CHIP_CTRL``    RW     Role and timing reference
``0x000C``  ``CHIP_STATUS``  RO     Timing reference in use
``0x0010``  ``FRAME_COUNT``  RO     Frames since reset, wraps
``0x0014``  ``IRQ_SUMMARY``  RO     Bit *p* set while pair *p* requests the interrupt
``0x0018``  ``PAIRS``        RO     ``NUM_PAIRS`` in bits 3:0, ``LANES`` in bits 12:8
=========== ================ ====== ===========================================

``CHIP_CTRL`` fields:

====== =============== ===== =========================================================
Bits   Field           Reset Description
====== =============== ===== =========================================================
0      ``ROLE``        0     0 master, 1 slave. Takes effect at the next frame boundary.
                             Change it only while every pair is in IDLE.
2:1    ``REF_PAIR``    0     Preferred timing reference pair (0 to ``NUM_PAIRS`` - 1)
3      ``REF_AUTO``    1     Move the reference when the preferred pair is lost
====== =============== ===== =========================================================

Bit *p* of ``IRQ_SUMMARY`` is high while pair *p* has a bit set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It changes in the first cycle in which
either register reads its new value, and ``irq_o`` follows one cycle later.
So after an event whose ``IRQ_STATUS`` bit reads as set from cycle *t*,
``IRQ_SUMMARY`` is set from *t* and ``irq_o`` from *t* + 1. After an
``IRQ_ENABLE`` write that completes in cycle *t*, they change from *t* + 1
and *t* + 2.

``CHIP_STATUS`` fields: bits 1:0 ``REF_IN_USE`` (the value on
``pll_ref_pair_o``), bit 2 ``REF_HOLD`` (the value on ``pll_ref_hold_o``).

Reference selection. A pair is usable as the timing reference while it is
in a state whose timing loop runs (FAR_TRAIN on a slave, and every later
state up to DATA) and not in reset. On a master chip ``pll_ref_hold_o`` is
low and the reference is ``REF_PAIR``. On a slave chip the reference in use
is ``REF_PAIR`` while that pair is usable. When the pair in use stops being
usable (a pair reset, FAIL, loss of the far-end signal, or the slave's
ECHO_TRAIN), ``pll_ref_hold_o`` is raised at once. With ``REF_AUTO`` set,
the reference then moves at the next frame boundary, and hold is released
at the boundary one frame after the move. With ``REF_AUTO`` clear the
reference moves only to ``REF_PAIR``, so hold stays high until ``REF_PAIR``
is usable again.

Every move and return is decided at a frame boundary. A pair is a candidate
at a boundary when it is usable in slot 47 of the frame that ends there and
still usable after the boundary. A pair whose ``RESET`` write completes in
slot 47, or that enters FAIL or leaves its usable states at that boundary,
is therefore never taken. A move takes ``REF_PAIR`` when it is a candidate.
Otherwise it takes the candidate whose timing loop has run the longest,
counted from the boundary at which the pair last became usable, and among
candidates that became usable at the same boundary the lowest-numbered one.
The chip has no lock indication of its own for the timing loop, so the time
since the loop started stands in for it. A move can take a pair in any
usable state, not only in DATA.

The special cases follow the same rule:

- If no pair is a candidate, hold stays high and the move is decided again
  at the next boundary.
- If the new pair stops being usable before hold is released, hold stays
  high and the move is decided again at the first boundary after the loss.
  A new pair that leaves its usable states at the release boundary is lost
  at that boundary, so its replacement is decided one frame later.
- If the pair in use is usable again before a move, hold falls in the first
  cycle in which it is usable, and no move takes place.
- While the reference is not ``REF_PAIR`` and the pair in use is usable, the
  reference returns to ``REF_PAIR`` at the first boundary at which
  ``REF_PAIR`` is a candidate. This is the boundary that ends the first
  frame in which ``REF_PAIR`` is usable again. A return leaves hold as it
  is, except at the release boundary of a move, where hold is released as
  planned.
- A pair in use that is not usable in slot 47 but usable after the boundary
  stays the reference. Hold falls in slot 0, and no move or return is made
  at that boundary. A return needs the pair in use usable in slot 47 and
  after the boundary.

On a slave chip a ``REF_PAIR`` write changes nothing before the next frame
boundary, where the reference returns or moves to the new pair by the rules
above. A write that completes in slot 47 is taken at the boundary one frame
later. A chip that becomes a slave starts from the ``REF_PAIR`` in force
after that boundary, a write that completes in slot 47 included.

The outputs and ``CHIP_STATUS`` change in these cycles. A cycle *t* is the
cycle in which the causing write completes, and the outputs show the new
value from the cycle given.

====== ============================================ ==========================================
Chip   Cause                                        First cycle with the new outputs
====== ============================================ ==========================================
Master ``REF_PAIR`` written in cycle *t*            *t* + 2, ``pll_ref_pair_o`` is the new pair
Master ``ROLE`` becomes master at the boundary that Slot 1 of frame *n* + 1, reference
       ends frame *n*                               ``REF_PAIR`` and hold low
Slave  ``ROLE`` becomes slave at the boundary that  Slot 1 of frame *n* + 1. The reference
       ends frame *n*                               stays ``REF_PAIR``, and hold rises if that
                                                    pair is not usable.
Slave  ``PAIR_CMD.RESET`` of the pair in use        *t* + 1, hold high
       written in cycle *t*
Slave  The pair in use leaves a usable state at the Slot 0 of frame *n* + 1, hold high
       boundary that ends frame *n* (FAIL included)
Slave  Move at the boundary that ends frame *n*,    Slot 0 of frame *n* + 1 for the new
       the pair in use usable neither in slot 47    reference, slot 0 of frame *n* + 2 for
       nor after the boundary, and ``REF_AUTO`` set hold low
       or ``REF_PAIR`` a candidate
Slave  Move, with no candidate at the boundary that Hold stays high. The move is decided
       ends frame *n*                               again at the boundary that ends frame
                                                    *n* + 1.
Slave  Move, with ``REF_AUTO`` clear and            Hold stays high, the reference does not
       ``REF_PAIR`` not a candidate                 change
Slave  The new pair is lost in frame *n* + 1, after Hold stays high. The move is decided
       a move at the boundary that ends frame *n*   again at the boundary that ends frame
                                                    *n* + 1 (reset in frame *n* + 1), or
                                                    frame *n* + 2 (lost at the boundary that
                                                    ends frame *n* + 1).
Slave  The pair in use is usable again before a     The first cycle in which it is usable,
       move                                         hold low
Slave  Return, with ``REF_PAIR`` a candidate at the Slot 0 of frame *n* + 1, reference
       boundary that ends frame *n* and the pair in ``REF_PAIR``, hold unchanged (or
       use usable                                   released, at a release boundary)
====== ============================================ ==========================================

Pair registers
~~~~~~~~~~~~~~

These registers are present for each pair at the pair's window.

========== =================== ====== ======================================================
Offset     Name                Access Description
========== =================== ====== ======================================================
``0x000``  ``MODE``            RW     Staged. Bit 0 ``MANUAL``, bits 7:4 ``STATE``
``0x004``  ``RATE``            RW     Staged. Bits 2:0 ``TX_BITS``, bits 10:8 ``RX_BITS``
``0x008``  ``PAIR_CMD``        CMD    Commands and pending flags
``0x00C``  ``COMMIT_INDEX``    RW     DATA symbol index for an indexed commit
``0x010``  ``STATUS``          RO     Present state and flags
``0x014``  ``IRQ_STATUS``      W1C    Sticky event flags
``0x018``  ``IRQ_ENABLE``      RW     Interrupt enables, same bits as ``IRQ_STATUS``
``0x01C``  ``TX_DATA_INDEX``   RO     Transmit DATA symbol counter
``0x020``  ``RX_DATA_INDEX``   RO     Receive DATA symbol counter
``0x040``  ``CNT_TX_UNDERRUN`` RO     Transmit payload underruns
``0x044``  ``CNT_RX_OVERRUN``  RO     Receive payload overruns
``0x048``  ``CNT_DAC_UNDER``   RO     DAC underflow events (FIFO empty at a strobe, or full
                                      at a shaper write)
``0x04C``  ``CNT_ADC_OVER``    RO     ADC FIFO full at a strobe
``0x050``  ``CNT_ADC_UNDER``   RO     ADC FIFO empty at a drain slot
========== =================== ====== ======================================================

Counters are 32 bits, wrap, and are cleared by the global reset, by a pair
reset and by ``PAIR_CMD.CLEAR_COUNTERS``. A counter increments at the same
edge as the ``IRQ_STATUS`` bit of its event is set, so a read returns the new
count from the cycle given for that bit under ``IRQ_STATUS``. A
``CLEAR_COUNTERS`` write that completes in cycle *t* reads zero from cycle
*t* + 1, and an event in cycle *t* is not counted. A pair reset clears the
counters from the cycle after the ``RESET`` write completes.

``MODE``. With ``MANUAL`` set, the pair's state is forced to ``STATE`` at
the commit. With ``MANUAL`` clear, the pair's sequencer sets the state. The
state encoding is:

===== =================
Value State
===== =================
0     IDLE
1     SILENCE
2     ECHO_TRAIN
3     FAR_TRAIN
4     DUPLEX_TRAIN
5     DFE_EXPORT
6     SWITCHOVER
7     DATA
8     FAIL
===== =================

A write of ``STATE`` above 8 completes with an error. What each state does
in each unit is given in the datapath and startup specifications.

``RATE``. ``TX_BITS`` and ``RX_BITS`` are information bits per symbol, 3 to
6 (16-, 32-, 64- and 128-PAM). A value outside 3 to 6 completes with an
error. The reset value is 6 for both.

``PAIR_CMD`` bits. Writing one requests the action. A read returns one for
each request still pending.

===== ===================== ===============================================================
Bit   Name                  Action
===== ===================== ===============================================================
0     ``COMMIT``            Load every staged register into its active copy at the next
                            frame boundary
1     ``COMMIT_AT_INDEX``   Load ``RATE.TX_BITS`` for transmit DATA symbol ``COMMIT_INDEX``
                            and later ones, and ``RATE.RX_BITS`` for receive DATA symbol
                            ``COMMIT_INDEX`` and later ones. Each half stays pending until
                            its counter reaches the index.
2     ``SHP_SWAP``          Swap the shaper banks (see the shaper section)
3     ``PRE_LOAD``          Copy the precoder staging bank into the active bank at the
                            next frame boundary
4     ``CLEAR_COUNTERS``    Clear the pair's counters at once (no pending flag)
5     ``RESET``             Pair reset (see Resets)
6     ``SNAP_REQ``          Request a coefficient snapshot
7     ``SNAP_RELEASE``      Release the snapshot. A release written while no snapshot is
                            requested or in force has no effect and sets no pending flag.
===== ===================== ===============================================================

A ``RESET`` write to a pair that is not in reset starts the reset, and every
other bit of that write is dropped without an error. While the pair is in
reset (``STATUS.IN_RESET`` reads 1), a write that sets ``COMMIT``,
``COMMIT_AT_INDEX``, ``SHP_SWAP``, ``PRE_LOAD``, ``SNAP_REQ`` or
``SNAP_RELEASE`` completes with an error, and no bit of it has an effect. A
write that sets only ``RESET`` or ``CLEAR_COUNTERS``, or both, completes
without an error and has no effect, so the reset in progress ends as it
would have. A request that is pending when a pair reset begins is dropped,
and its flag reads zero from cycle *t* + 1, where *t* is the cycle in which
the ``RESET`` write completes. The ``RESET`` flag itself reads one from
*t* + 1 until the frame boundary that starts the clearing frame, unless *t*
is slot 47.

``COMMIT_AT_INDEX`` takes ``COMMIT_INDEX`` and the staged ``RATE`` as they
are when it is written. The transmit half takes effect at the boundary into
the frame that forms transmit DATA symbol ``COMMIT_INDEX``, so it stays
pending while the transmitter forms no DATA symbol. The receive half
compares ``RX_DATA_INDEX`` at each frame boundary. That counter is zero
outside data mode, so a receive half with ``COMMIT_INDEX`` at 0 takes effect
at the next frame boundary while the receiver is out of data mode.

``STATUS`` fields: bits 3:0 ``STATE`` (active), bits 6:4 ``TX_BITS``
(active), bits 10:8 ``RX_BITS`` (active), bit 12 ``SHP_BANK`` (bank in use
this frame), bit 13 ``IN_RESET``, bit 14 ``SNAP_IN_FORCE``, bit 15
``DAC_STARTED``, bit 16 ``ADC_STARTED``, bit 17 ``TX_DATA`` (the transmitter
sends DATA symbols).

The reset and start flags change in these cycles, where *t* is the cycle in
which a ``PAIR_CMD.RESET`` write completes:

================= ============================================ ==================================
Field             Set from                                     Cleared from
================= ============================================ ==================================
``IN_RESET``      *t* + 1                                      Slot 0 of the first frame in
                                                               which the pair runs
``DAC_STARTED``   The cycle after the shaper write that brings *t* + 2
                  the FIFO to four samples, slot 32 of the
                  first frame in which the pair runs
``ADC_STARTED``   Slot 0 of the frame after the first          *t* + 2
                  boundary at which the FIFO holds four
                  samples
================= ============================================ ==================================

``TX_DATA_INDEX`` changes at the edge that ends slot 47, and at no other
edge except in a pair reset. Through every slot of a frame in which the
transmitter forms a DATA symbol, it holds the index of that symbol, counted
from zero at the first DATA symbol of the run. Through every slot of a frame
in which the transmitter forms no DATA symbol, it is zero. A pair reset clears
it from cycle *t* + 2.

``IRQ_STATUS`` bits, each set by its event and cleared by writing one:

===== ==================== ===============================================
Bit   Name                 Event
===== ==================== ===============================================
0     ``ADC_OVER``         ADC FIFO full at a strobe
1     ``ADC_UNDER``        ADC FIFO empty at a drain slot
2     ``DAC_UNDER``        DAC FIFO empty at a strobe, or full at a shaper
                           write
3     ``TX_UNDERRUN``      No transmit beat for a DATA symbol
4     ``RX_OVERRUN``       Receive beat dropped
5     ``FAIL``             The sequencer entered FAIL
6     ``SIGNAL_LOST``      Far-end signal lost in DATA
7     ``STATE_CHANGE``     The pair's state changed
8     ``SATURATION``       An echo accumulator or coefficient saturated
===== ==================== ===============================================

Each bit reads as set from the cycle given below, on the master and on the
slave chip alike. A write of one that completes in cycle *t* clears the bit
from cycle *t* + 1, unless the bit is set again at the same edge, in which
case it stays set. From the cycle after a
``PAIR_CMD.RESET`` write completes until the pair runs again, every bit is
zero and events are ignored.

===================== ============================================ ==========================
Bit                   Cycle of the event                           First cycle that reads it
===================== ============================================ ==========================
``ADC_OVER``          The strobe cycle of the dropped sample       The cycle after
``ADC_UNDER``         Slot 8 or 20 with the FIFO empty             Slot 9 or 21
``DAC_UNDER``         The strobe cycle that finds the FIFO empty,  The cycle after
                      or the shaper write (slots 28 to 31) that
                      finds it full
``TX_UNDERRUN``       Slot 32, after a window that closed in slot  Slot 33
                      31 with no beat accepted
``RX_OVERRUN``        The cycle in which a decoded beat is dropped The cycle after
``FAIL``              The boundary into FAIL                       Slot 0 of the first frame
                                                                   in FAIL
``SIGNAL_LOST``       The cycle in which the loss is declared      The cycle after
``STATE_CHANGE``      The boundary at which the state changes      Slot 0 of the first frame
                                                                   in the new state
``SATURATION``        Slot 4 of frame *n* + 1, in which pass *n*'s Slot 5 of frame *n* + 1
                      saturation counts are loaded (echo
                      canceller specification, section Work
                      counters)
===================== ============================================ ==========================

Coefficient windows
~~~~~~~~~~~~~~~~~~~

Each coefficient occupies one 32-bit word, right-aligned and sign-extended on
reads. A write takes the low bits of the word and ignores the rest.

=================== ========= ========== =================================================
Offset              Words     Width      Contents
=================== ========= ========== =================================================
``0x0400``          64        16         Precoder staging bank, tap *k* at ``0x0400 + 4(k-1)``
``0x0500``          64        16         Precoder active bank (RO)
``0x0600``          64        16         Export bank, sent in export frames
``0x0700``          64        24         DFE coefficients
``0x0800``          32        24         FFE coefficients
``0x0A00``          96        16         Shaper bank 0, tap *j* at ``0x0A00 + 4j``
``0x0C00``          96        16         Shaper bank 1, tap *j* at ``0x0C00 + 4j``
``0x1000``          768       26         Echo coefficients, phase *q* tap *k* at
                                         ``0x1000 + 4(384q + k)``
=================== ========= ========== =================================================

The registers of the adaptive units (echo canceller, NLMS, receiver,
decision unit, sequencer, monitors) are listed under "Registers of the
adaptive units" below.

Resets
------

Global reset. While ``rst_ni`` is low every register, counter and state
takes its reset value. After ``rst_ni`` is released, every pair is in reset
during frame 0, while its echo canceller clears its coefficient memory, and
runs from frame 1 on. The registers accept accesses from the first cycle
after the release. A coefficient-window access that completes in frame 0
completes with an error and has no effect.

Pair reset. ``PAIR_CMD.RESET`` puts the pair in reset from the cycle after
the write completes until the end of the first whole frame that follows
(the clearing pass). So the pair is in reset for one to two frames, and it
runs again from a frame boundary. While a pair is in reset:

- its datapath state, FIFOs, counters, sticky flags and coefficient banks
  take their reset values, and its state is IDLE with ``MODE``, ``RATE``,
  ``IRQ_ENABLE`` and ``COMMIT_INDEX`` kept
- ``tx_payload_ready_o`` and ``rx_payload_valid_o`` are low
- ADC strobes are dropped without an event, and the DAC port and
  ``pll_phase_o`` drive zero from the second cycle of the reset on, because
  both are driven from flops
- a coefficient-window access completes with an error and has no effect,
  and so does one that was waiting when the reset began
- a ``PAIR_CMD`` write that requests anything but ``RESET`` or
  ``CLEAR_COUNTERS`` completes with an error and has no effect, and every
  request that was pending is dropped (see ``PAIR_CMD``)
- ``STATUS.IN_RESET`` is set

Other pairs are not disturbed. A pair that leaves reset behaves as after the
global reset: its transmitter starts in IDLE, and both FIFOs apply their
start rules again.

Requests that meet
------------------

=================================================== ==============================================
Requests                                            Outcome
=================================================== ==============================================
Shaper swap and a write to the bank not in use      The write lands first, the swap uses it
Two shaper swaps in one frame                       One swap
Write to the shaper bank in use                     Error, no effect
``PRE_LOAD`` and a staging write, same frame        The load at the frame boundary includes the
                                                    write
``COMMIT`` and a staged-register write, same frame  The commit at the frame boundary includes the
                                                    write
``COMMIT`` while ``COMMIT_AT_INDEX`` pends          ``COMMIT`` applies every field at the boundary
                                                    and cancels the indexed commit
Coefficient access and a pair reset                 Error, no effect (see Resets)
``PAIR_CMD`` write and a pair reset in progress     Error if the write sets a bit other than
                                                    ``RESET`` and ``CLEAR_COUNTERS``, and no
                                                    effect in either case
``RESET`` and other ``PAIR_CMD`` bits in one write  The reset takes effect, and the other bits
                                                    are dropped without an error
Pending request and a pair reset                    The request is dropped, and its pending flag
                                                    reads zero from the first cycle of the reset
=================================================== ==============================================

Registers of the adaptive units
-------------------------------

These registers belong to the echo canceller, the step control, the
receiver, the decision unit, the sequencer and the monitors of each pair, at
offsets in the pair's window. Their behaviour is specified in the echo
canceller, receiver and startup specifications. A register marked
"Staged" behaves like the staged registers above. A write out of a field's range
completes with an error. Reset values are those of both copies.

=========== ========================== ====== ===================================================
Offset      Name                       Access Fields (range, reset)
=========== ========================== ====== ===================================================
``0x02C``   ``SEQ_CTRL``               RW     Bit 0 ``ENABLE`` (0). In force from the next frame
                                              boundary.
``0x030``   ``SNAP_SEL``               RW     Bit 0 ``EC``, bit 1 ``FFE``, bit 2 ``DFE`` (0).
                                              Sampled when ``PAIR_CMD.SNAP_REQ`` is written.
``0x034``   ``SEQ_STATUS``             RO     Bits 3:0 ``SEGMENT`` (0 to 7),
                                              bit 4 ``ONSET_WAIT``, bit 5 ``ENERGY``, bit 6
                                              ``GUARD``, bit 7 ``RX_DATA``, bits 10:8
                                              ``FAIL_CAUSE``, bit 11 ``FFE_ON``
``0x038``   ``SEQ_COUNT``              RO     Bits 19:0, symbols in the present state, saturating
``0x058``   ``CNT_EC_ACC_SAT``         RO     Half passes with a saturated sum
``0x05C``   ``CNT_EC_COEF_SAT``        RO     Saturated coefficient updates
``0x060``   ``CNT_EXPORT_GOOD``        RO     Export frames received with a good CRC
``0x064``   ``CNT_EXPORT_BAD``         RO     Export frames received with a bad CRC or rate
``0x068``   ``CNT_SIGNAL_LOST``        RO     Losses of the far-end signal
``0x06C``   ``EC_PROD_LAST``           RO     Products of the last complete pass
``0x070``   ``EC_UPD_LAST``            RO     Updates of the last complete pass
``0x074``   ``EC_PROD_TOTAL``          RO     Products, cumulative
``0x078``   ``EC_UPD_TOTAL``           RO     Updates, cumulative
``0x080``   ``EXPORT_STATUS``          RO     Bit 0 ``HOLD_FAR``, bit 1 ``FAR_ACK``, bit 2
                                              ``FAR_MARKER``, bit 3 ``ACK_SENT``, bit 4 ``LOCKED``,
                                              bits 6:5 ``DEFRAMER`` (0 SEARCH, 1 RECEIVE,
                                              2 POSITION), bits 10:8 ``FAR_BITS``
``0x084``   ``EC_STATUS``              RO     Bits 1:0 ``GEAR``, bit 2 ``DECISION``, bit 3
                                              ``UPDATING``, bits 24:16 ``TX_ON`` (0 to 384)
``0x104``   ``EC_CTRL``                RW     Bit 0 ``FREEZE`` (0). In force from the next frame
                                              boundary.
``0x108``   ``NLMS_LEAK``              RW     Staged. Bits 3:0 ``LEAK_SHIFT`` (6 to 8, 8)
``0x10C``   ``NLMS_EPS``               RW     Staged. Bits 15:0, LSB 2^-23 (1 to 65535, 16)
``0x110``   ``NLMS_MU_TRACK``          RW     Staged. Bits 15:0, LSB 2^-24 (683)
``0x114``   ``NLMS_MU_GEAR0``          RW     Staged. Bits 15:0, LSB 2^-24 (43690)
``0x118``   ``NLMS_MU_GEAR1``          RW     Staged. Bits 15:0 (21845)
``0x11C``   ``NLMS_MU_GEAR2``          RW     Staged. Bits 15:0 (10923)
``0x120``   ``NLMS_MU_GEAR3``          RW     Staged. Bits 15:0 (5461)
``0x124``   ``NLMS_GEAR_LEN0``         RW     Staged. Bits 19:0, symbols (4096)
``0x128``   ``NLMS_GEAR_LEN1``         RW     Staged. Bits 19:0 (4096)
``0x12C``   ``NLMS_GEAR_LEN2``         RW     Staged. Bits 19:0 (8192)
``0x130``   ``NLMS_P``                 RO     P(n), Q1.31, or LSB 2^-22 with the decision source
``0x134``   ``NLMS_G``                 RO     Bits 27:0, g(n), LSB 2^-32
``0x140``   ``RX_GAIN``                RW     Bits 15:0, Q3.13 (0x2000). In force from the next
                                              frame boundary.
``0x144``   ``RX_DC``                  RW     Staged. Bits 4:0 ``DC_SHIFT`` (8 to 24, 16)
``0x148``   ``RX_FFE_CTRL``            RW     Staged. Bits 4:0 ``REF_TAP`` (10), bits 12:8
                                              ``MU_SHIFT`` (2 to 24, 10), bits 31:16 ``START``
                                              (4096)
``0x14C``   ``RX_FFE_REF``             RW     Staged. Bits 23:0 ``VALUE``, Q5.18 (0x040000)
``0x150``   ``RX_DFE_CTRL``            RW     Staged. Bits 4:0 ``MU_SHIFT`` (6 to 20, 10)
``0x154``   ``RX_TIMING``              RW     Staged. Bits 4:0 ``KP`` (0 to 16, 12), bits 12:8
                                              ``KI`` (0 to 16, 4), bit 16 ``I_EN`` (1)
``0x158``   ``RX_PHASE``               RO     Theta(n), LSB 2^-32 symbol
``0x15C``   ``RX_TIMING_INT``          RO     I(n), LSB 2^-32 symbol
``0x180``   ``MON_CTRL``               RW     Staged. Bits 4:0 ``MON_SHIFT`` (4 to 16, 10),
                                              bits 12:8 ``ED_SHIFT`` (2 to 12, 6)
``0x184``   ``MON_PWR_D``              RO     Power of dg_0, Q2.30
``0x188``   ``MON_PWR_R``              RO     Power of residual_0, Q2.30
``0x18C``   ``MON_PWR_E``              RO     Power of e, Q2.30
``0x190``   ``MON_PWR_ED``             RO     Energy-detect power of residual_0, Q2.30
``0x194``   ``MON_PM_GROWTH``          RO     Bits 23:0, path-metric growth, LSB 2^-8
``0x1C0``   ``SEQ_QUIET``              RW     Staged. Bits 19:0, symbols (1 to 2^20 - 1, 2048).
                                              The slave's guard, and half the master's silence
``0x1C4``   ``SEQ_SEG2``               RW     Staged. Bits 19:0 (1 to 2^20 - 1, 16384)
``0x1C8``   ``SEQ_SEG3``               RW     Staged. Bits 19:0 (1 to 2^20 - 1, 16384)
``0x1CC``   ``SEQ_SEG4``               RW     Staged. Bits 19:0 (1 to 2^20 - 1, 32768)
``0x1D0``   ``SEQ_SEG5``               RW     Staged. Bits 19:0 (1 to 2^20 - 1, 32768)
``0x1D4``   ``SEQ_GUARD``              RW     Staged. Bits 15:0, symbols (1024)
``0x1D8``   ``SEQ_EXPORT_TIMEOUT``     RW     Staged. Bits 19:0 (1 to 2^20 - 1, 65536)
``0x1DC``   ``SEQ_SILENCE_TIMEOUT``    RW     Staged. Bits 19:0 (1 to 2^20 - 1, 524288)
``0x1E0``   ``SEQ_ED_LEVEL``           RW     Staged. Q2.30 (0x00004000)
``0x1E4``   ``SEQ_ERLE_MIN``           RW     Staged. Bits 19:0, power ratio (31623)
``0x1E8``   ``SEQ_MSE_MAX``            RW     Staged. Q2.30 (0x00040000)
``0x1EC``   ``SEQ_LOS_METRIC``         RW     Staged. Bits 23:0, LSB 2^-8 (0x019000)
``0x1F0``   ``SEQ_LOS_COUNT``          RW     Staged. Bits 15:0, symbols (1 to 65535, 256)
=========== ========================== ====== ===================================================

Counters in this table behave like the other counters, and ``EC_PROD_LAST``
and ``EC_UPD_LAST`` are also reloaded after every pass. A write to
``RX_GAIN`` completes with an error unless the pair's state is IDLE, SILENCE
or FAIL. The RW registers of this table keep their values, both copies where
staged, through a pair reset, and every other register of this table takes
its reset value. The sequencer writes both copies of ``RATE.RX_BITS`` when it
receives the far end's first good export frame. The staged copy is written
at once and the active copy at the next frame boundary, because the active
rates change only at frame boundaries.

In the FFE window, the word of tap ``RX_FFE_CTRL.REF_TAP`` reads the active
``RX_FFE_REF.VALUE``, and a write to it completes with an error. An access
to the echo window waits for the pass to read the row that holds the
coefficient.

These requests can meet on the adaptive units' state:

================================================ =================================================
Requests                                         Outcome
================================================ =================================================
``SNAP_REQ`` while updates are written           The hold starts at the next frame boundary. The
                                                 echo rows written in slots 0 to 4 of that frame
                                                 still carry the previous pass's updates.
Read of a held set before the hold is in force   The read waits until the snapshot is in force
``SNAP_REQ`` and ``SNAP_RELEASE`` in one write   The release wins and no hold starts
``SNAP_REQ`` while a snapshot is in force        No effect
Snapshot and any other reason to hold updates    Independent. Updates are written only when
                                                 nothing holds them (``EC_CTRL.FREEZE``, a guard,
                                                 the 384 symbols after the transmitter turns on).
Snapshot during ECHO_TRAIN                       Held passes do not advance the gear counter
Snapshot when the sequencer enters DFE_EXPORT    The export bank takes the held DFE values
Snapshot and a pair reset                        The snapshot ends, and a waiting read completes
                                                 with an error
Echo read and the pass                           Returns the coefficient as that pass reads it,
                                                 two slots after the read slot
Echo write and the pass                          Replaces that pass's write-back of the
                                                 coefficient. Its update is dropped and not
                                                 counted, and its filter uses the old value.
Echo write while a snapshot is in force          The write lands, and later reads return it
FFE or DFE write and that tap's LMS update       In one cycle, the written value is kept and the
                                                 update is lost
Deframer and APB write one staging-bank tap      In one cycle, the deframer's value is kept
Deframer and APB write ``RATE`` in one cycle     ``RX_BITS`` takes the far end's rate and
                                                 ``TX_BITS`` the written value
Deframer's rate load and ``COMMIT`` in one       The active ``RX_BITS`` takes the far end's rate
frame                                            at the boundary, and ``TX_BITS`` the committed
                                                 value
================================================ =================================================
