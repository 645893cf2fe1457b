Telecommand decoder
===================

The telecommand decoder (``gb_tc_dec``) turns the uncoded channel bits of a
receive channel in telecommand mode into CLTUs in the frame buffer, following
the CCSDS TC Synchronization and Channel Coding recommendation. It is shared
by the channels and works bit-serially, like frame sync. Each channel has a
small context in flops: its state, a 64-bit shift register that holds the
search window or the codeblock being received, the derandomizer and the
bookkeeping of the piece it is filling. The work at the end of a codeblock
(syndrome, correction, derandomizing, CRC and the frame buffer writes) is done
by one shared engine, the job, for one channel at a time.

A channel's context is either in SEARCH, where it looks for the start
sequence, or in DECODE, where it takes 64-bit codeblocks. Every accepted
codeblock gives 7 information octets, which go to the channel's frame buffer
slot. A CLTU is delivered as one or more pieces of at most 146 codeblocks,
each offered to the DMA as a record (interface document, "Telecommand
record"). The first rejected codeblock, normally the tail sequence, ends the
CLTU. A soft reset, a channel abort, the loss of TRACK or symbol lock, a
commit and an upset also end it, and each of them closes the open piece in the slot that the
decoder already holds.

Ports
-----

Channel ``c`` of a per-channel port is bit ``c``, or bits ``[c*W +: W]`` of a
wider one.

.. list-table::
   :header-rows: 1
   :widths: 26 6 10 58

   * - port
     - dir
     - width
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``reg_tc_mode``, ``reg_tc_sec``, ``reg_tc_derand``, ``reg_tc_tol``
     - in
     - NCH each
     - active ``CH_SF`` bits 24 to 27
   * - ``reg_commit_apply``
     - in
     - NCH
     - pulse, a rate-switch commit of the channel applied
   * - ``reg_srst``
     - in
     - NCH
     - level, ``CH_CTRL.SRST`` as the register block holds it
   * - ``seq_abort``
     - in
     - NCH
     - level, channel abort, also raised by a soft reset and when the channel
       leaves TRACK
   * - ``seq_track``
     - in
     - NCH
     - level, the channel is in TRACK
   * - ``sym_lock``
     - in
     - NCH
     - level, symbol sync is locked
   * - ``sym_valid``, ``sym_bit``
     - in
     - NCH each
     - pulse with a soft symbol, and its channel bit (soft symbol bit 2)
   * - ``fsy_slot_free``, ``fsy_slot_next``
     - in
     - NCH each
     - the channel's next slot is free in this cycle, and its index
   * - ``tc_slot_take``
     - out
     - NCH
     - pulse, the decoder takes the channel's next slot
   * - ``tc_fb_req``, ``tc_fb_addr``, ``tc_fb_wdata``
     - out
     - 1, 10, 32
     - frame buffer word write, held until acknowledged or withdrawn by an
       end, to address ``{chan, slot, word}`` with an 8-bit word index
   * - ``fsy_tc_fb_ack``
     - in
     - 1
     - the write is done in this cycle
   * - ``tc_piece_valid``
     - out
     - NCH
     - pulse, a piece is offered
   * - ``tc_piece_slot``, ``tc_piece_bytes``, ``tc_piece_status``,
       ``tc_piece_crc``
     - out
     - NCH, NCH*11, NCH*32, NCH*16
     - the piece's slot, octet count, status word (bit 9 is 0) and CRC,
       valid in the pulse cycle
   * - ``tc_decode``, ``tc_invert``
     - out
     - NCH each
     - ``CH_STATUS`` bits 14 and 15
   * - ``tc_evt_cltu``, ``tc_evt_cb_ok``, ``tc_evt_cb_corr``,
       ``tc_evt_cb_rej``, ``tc_evt_abandon``, ``tc_evt_empty``
     - out
     - NCH each
     - counter events, one-cycle pulses (see Counters and status)
   * - ``tc_abort_ack``
     - out
     - NCH
     - abort acknowledgement
   * - ``tc_illegal``, ``tc_fault``
     - out
     - 1, NCH
     - upset check (see Upsets)

The small build has ``NCH = 1``, and the channel bit of ``tc_fb_addr`` is 0
there, as in frame sync's address. ``fsy_slot_free`` follows frame sync's rule
that a slot freed by ``dma_frame_done`` in the same cycle is free.

Channel bits
------------

A channel is enabled in a cycle when ``reg_tc_mode``, ``seq_track`` and
``sym_lock`` are high, ``reg_srst``, ``seq_abort`` and ``reg_commit_apply``
are low, and its context passes the upset check. A ``sym_valid`` pulse of an enabled channel
loads ``sym_bit`` into the channel's one-bit input register, and the bit can
be taken from the next cycle on. In a cycle in which the channel is not
enabled the register is cleared and ``sym_valid`` is ignored. A pulse that
finds the register still full, with its bit not taken in that cycle, is an
overflow. The new bit is then lost and the older one kept, and the checker
reports it. At the rates of the budget below it never happens.

The decoder takes at most one bit per cycle, and none while the job runs. In
a cycle without a job it takes channel 0's bit if channel 0 has one, and
otherwise channel 1's. A bit taken in cycle *t* updates the context at the
end of *t*.

The job still counts as running in the cycle in which an end drops it, so no
bit of either channel is taken in that cycle. The job is idle from the next
cycle, and a bit that waited can be taken then. Only an enabled channel
offers its bit, so a bit waiting in channel 0's register in a cycle in which
channel 0 has an end cause never holds back channel 1. That bit is cleared,
and channel 1's bit is taken in the same cycle if no job runs. For example,
if both channels have a bit waiting in cycle *t*, no job runs and channel 0
is aborted in *t*, channel 1's bit is taken in *t* and channel 0's bit is
dropped.

Start sequence search
---------------------

In SEARCH each bit taken is shifted into the low end of the channel's
register, so the window ``w`` is the last 16 bits with the newest in bit 0.
With ``d`` the number of bits in which ``w`` differs from 0xEB90, and ``tol``
equal to ``reg_tc_tol`` (0 or 1), a bit taken in SEARCH finds

* the start sequence when ``d <= tol`` (normal polarity),
* its complement 0x146F when ``16 - d <= tol`` (inverted polarity),

provided that at least 15 bits were taken in SEARCH before it. Both cannot
hold at once. The count of bits taken in SEARCH starts at 0 whenever the
context enters SEARCH, so after any end the start sequence must arrive
whole. Because a channel's bits wait while its own job runs, the bits after a
tail sequence are always searched, so back-to-back CLTUs need no idle bits.

On a hit the context enters DECODE at the end of the cycle with the bit
counter at 0, the polarity latched, the derandomizer set to all ones and
``tc_evt_cltu`` raised in that cycle. The CLTU sequence number of the channel
moves on by one, so the first CLTU after the hard reset is number 0.

Codeblocks
----------

In DECODE every bit taken is XORed with the polarity and shifted into the
channel's register. The first bit of the codeblock is ``b0`` and the 64th is
``b63``. Bits ``b0`` to ``b55`` are information bits, ``b56`` to ``b62`` the
complemented parity bits of the (63,56) code, and ``b63`` the filler bit,
which is ignored. Taking ``b63`` starts the job for the channel in the next
cycle, and the bit counter returns to 0.

The codeword is ``c(x) = sum b'_i x^(62-i)`` for ``i = 0 .. 62``, with
``b'_i = b_i`` for the information bits and ``b'_i = b_i XOR 1`` for the
parity bits. The syndrome ``s`` is ``c(x) mod g(x)`` with
``g(x) = x^7 + x^6 + x^2 + 1``, a 7-bit value whose bit ``k`` is the
coefficient of ``x^k``. The job forms it serially, one bit per cycle from
``b0`` on, as ``s = ((s << 1) | b'_i) XOR (0x45 if the old s[6] is 1)``,
starting from 0.

A codeblock is accepted when ``s = 0``. With ``reg_tc_sec`` set it is also
accepted when ``s`` is the syndrome of a single error, ``x^(62-i) mod g(x)``
for some ``i`` in 0 .. 62. Bit ``b_i`` is then flipped and the codeblock
counts as corrected, even when ``i`` is a parity position and the
information bits stay as they are. The 63 single-error syndromes are distinct
and nonzero, and the constant table ``rtl/include/gb_tc_synd.vh`` gives ``i``
for each of them, generated by ``rtl/include/gb_tc_synd.py``. Every other
syndrome rejects the codeblock. For example, a single error in ``b20`` gives
``s`` = 0x79 and one in ``b62`` gives ``s`` = 0x01. The job reads
``reg_tc_sec`` in its decision cycle and ``reg_tc_derand`` in its second
pass, and the search reads ``reg_tc_tol`` with each bit. These active words
change only at a commit, which ends the CLTU.

A rejected codeblock whose 64 bits after the polarity XOR equal
0xC5C5C5C5C5C5C579 (``b0`` the MSB of the first 0xC5) is the tail sequence and
ends the CLTU with cause TAIL. Every other rejected codeblock ends it with
cause REJECT. The tail's syndrome is 0x43, and the tail with one bit in error
never has a zero or single-error syndrome, so a tail is rejected in both modes
and a tail with one error ends the CLTU as REJECT. A codeblock received with
the wrong polarity, after a 180 degree phase slip, is rejected in both modes
as well.

Derandomizer
------------

With ``reg_tc_derand`` set, the information bits of accepted codeblocks, after
correction, are XORed with the CCSDS TC pseudo-random sequence of
``h(x) = x^8 + x^6 + x^4 + x^3 + x^2 + x + 1``. Its 8-bit state ``r`` is all
ones at the start of each CLTU and steps once per information bit of an
accepted codeblock. A step outputs ``r[7]`` and shifts in
``r[7] ^ r[6] ^ r[5] ^ r[4] ^ r[3] ^ r[1]`` at ``r[0]``. The sequence begins
FF 39 9E 5A 68 E9 06 F5 6C 89 2F A1 31 5E 08 C0 52. The state is held in three
voted copies (``gb_vote_reg``), stored inverted so that the reset value of the
copies is the all-ones state. The state steps in the job whether or not
``reg_tc_derand`` is set.

Octets, words and CRC
---------------------

The 56 output bits of a codeblock form 7 octets, ``b0`` being the MSB of the
first. Octet ``k`` of a piece is stored in lane ``k mod 4`` (bits
``8(k mod 4) + 7 .. 8(k mod 4)``) of word ``k / 4`` of the piece's slot, as
frame bytes are, and lanes past the end of the piece in its last word read 0.
A piece of ``n`` codeblocks has ``7n`` octets, 1,022 at most.

A codeblock whose first octet is octet ``k0 = 7m`` of its piece, with ``m``
codeblocks before it in the piece, touches two or three words:

.. list-table::
   :header-rows: 1

   * - ``k0 mod 4``
     - first word (``k0 / 4``)
     - middle word
     - last word
   * - 0
     - octets 0 to 3
     - none
     - octets 4 to 6, lanes 0 to 2
   * - 1
     - octets 0 to 2 in lanes 1 to 3
     - none
     - octets 3 to 6
   * - 2
     - octets 0 and 1 in lanes 2 and 3
     - octets 2 to 5
     - octet 6, lane 0
   * - 3
     - octet 0 in lane 3
     - octets 1 to 4
     - octets 5 and 6, lanes 0 and 1

``m`` mod 4 = 0, 1, 2 and 3 give ``k0`` mod 4 = 0, 3, 2 and 1. The lanes of
the first word below ``k0 mod 4`` belong to the codeblocks before, and the
context keeps them so that the word can be written whole. The middle word is
written as soon as its last octet is formed, then the last word, and the
first word last of all. Lanes past the last octet are written as 0. The first
word is written last because it holds octets that the piece already owns, so
a codeblock that is discarded before its commit never alters them, and every
other word it may have written lies past the end of the piece.

The piece CRC is CRC-16-CCITT (polynomial 0x1021, initial value 0xFFFF, no
reflection, no final XOR) over the piece's octets in order. The job updates it
one output bit at a time as it forms the octets, before they reach any
register that holds them for the write, and the DMA runs the same register
over the octets it reads from the slot.

Pieces and offers
-----------------

A CLTU takes a slot for its first accepted codeblock, never for its start
sequence, and a new slot for an accepted codeblock that finds its piece full
(146 codeblocks). Such a codeblock looks at ``fsy_slot_free`` in the job's
check cycle (see Timing). If the slot is free, the job latches
``fsy_slot_next``, writes the codeblock's words into that slot and takes it
with ``tc_slot_take`` in the commit cycle. While a channel is in telecommand
mode only the decoder takes its slots, so the slot stays free until then. A
full piece is offered in the same commit cycle, with the last flag clear and
cause 0. It is offered only then, once the next codeblock is known to be an
accept, so that a CLTU of exactly 146 codeblocks still ends with its last
flag in that piece.

If the slot is not free in the check cycle, the CLTU is abandoned there.
``tc_evt_abandon`` is raised, a full piece is offered as above (last flag
clear), the codeblock is not written, and the context returns to SEARCH. No
last piece ever comes for that CLTU.

When a CLTU ends for any cause while the channel holds a slot, its open piece
is offered at once in that slot with the last flag and the cause. A CLTU that
ends holding no slot accepted no codeblock. It raises ``tc_evt_empty`` and
writes nothing. Every slot taken is offered exactly once, and a slot is never
taken only to report an end.

The offer on ``tc_piece_valid[c]`` is a one-cycle pulse with its fields valid
in that cycle. It never waits for the DMA, because the octets are already in
the slot. Both channels can offer in the same cycle, one piece each at most.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``tc_piece_slot``
     - the slot the piece fills
   * - ``tc_piece_bytes``
     - 7 times the codeblocks in the piece
   * - ``tc_piece_crc``
     - CRC of the piece's octets
   * - ``tc_piece_status`` bits 7:0
     - codeblocks in the piece, 1 to 146
   * - bit 8
     - channel
   * - bit 9
     - 0 (the DMA sets the buffer error)
   * - bit 10
     - polarity of the CLTU, 1 when it began with 0x146F
   * - bit 11
     - last piece of the CLTU
   * - bits 14:12
     - end cause in the last piece, 0 otherwise
   * - bit 15
     - 1
   * - bits 23:16
     - corrected codeblocks in the piece
   * - bits 27:24
     - piece index within the CLTU, from 0, modulo 16
   * - bits 31:28
     - CLTU sequence number of the channel, modulo 16

End causes
----------

The first six causes below are checked in every cycle for every channel,
whatever the job does. When several hold in one cycle, the first in the table
wins.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - cause
     - name
     - condition in the cycle
   * - 5
     - ``ABORT``
     - ``reg_srst[c]`` is high
   * - 7
     - ``UPSET``
     - the channel's context, or the job while it serves the channel, fails
       the upset check
   * - 4
     - ``TRACK_LOSS``
     - ``seq_track[c]`` is low
   * - 5
     - ``ABORT``
     - ``seq_abort[c]`` is high while the channel is in TRACK (for example
       after a fault of another unit's channel context)
   * - 3
     - ``SYM_LOSS``
     - ``sym_lock[c]`` is low
   * - 6
     - ``COMMIT``
     - ``reg_commit_apply[c]`` is high, or ``reg_tc_mode[c]`` is low
   * - 1
     - ``TAIL``
     - the job rejects the exact tail sequence
   * - 2
     - ``REJECT``
     - the job rejects any other codeblock

``reg_tc_mode`` can only fall with a commit, apart from an upset of the active
``CH_SF``, so ``COMMIT`` covers both.

The sequencer raises ``seq_abort`` in the cycle in which it leaves TRACK,
whether it leaves for a soft reset or for a loss of lock, so the two ports
alone cannot tell these apart. We therefore take the soft reset bit as the
mark of a reset and rank a falling ``seq_track`` above ``seq_abort``. For
example, when the signal is lost in mid-CLTU the last piece is offered with
``TRACK_LOSS`` (or ``SYM_LOSS`` if symbol lock went first), and a write of
``CH_CTRL.SRST`` in mid-CLTU gives ``ABORT`` in the first cycle in which the
register holds the bit, one cycle before the sequencer's abort.

A cause of the first six in a cycle in which the channel's context is in
DECODE ends the CLTU in that cycle. The
piece is offered or ``tc_evt_empty`` raised in that cycle, a job of the
channel is dropped, its write request is withdrawn in that cycle and nothing
of its codeblock is counted, the input register is cleared, and the context
is in SEARCH from the next cycle with its search count at 0. In SEARCH the
same causes only clear the input register and the search count. The causes
are levels, so SEARCH holds while they last.

``TAIL`` and ``REJECT`` come from the job of the channel and end the CLTU in
the job's decision or check cycle, unless one of the first six causes holds
for the channel in that cycle. That cause then wins and the rejected
codeblock is not counted. The CLTU sequence number is not changed by an
end.

An abort is acknowledged with ``tc_abort_ack[c]`` in the cycle after
``seq_abort[c]`` is first high, and held until the cycle after it falls, as
frame sync does. The acknowledgement never waits for the DMA or the frame
buffer, because the open piece is offered in the abort's first cycle.

Timing
------

The cycle in which ``b63`` of a codeblock of channel ``c`` is taken is *T*.
The job runs from *T* + 1 and reads the channel's register by rotating it one
place per cycle, so that the bit read in a step is ``b0``, ``b1`` and so on.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - cycle
     - work
   * - *T*
     - ``b63`` taken
   * - *T* + 1 .. *T* + 64
     - first pass, step *k* = 0 .. 63 reads ``b_k`` in cycle *T* + 1 + *k*:
       syndrome ``s1`` over ``b0 .. b62``, tail compare over all 64 bits
   * - *T* + 64
     - decision. A rejected codeblock ends the CLTU here (``TAIL`` or
       ``REJECT``), ``tc_evt_cb_rej`` is raised for ``REJECT``, and the job
       ends
   * - *T* + 65 .. *T* + 127
     - second pass, step *k* = 0 .. 62 reads ``b_k`` again, forms a second
       syndrome ``s2`` over ``b0 .. b62``, and corrects, derandomizes and
       stores ``b0 .. b55`` and updates the CRC
   * - 1 cycle + waits
     - middle word write, when the codeblock has one. It comes in the cycle
       after the step that ends octet 5 (``k0 mod 4`` = 2, step 47) or
       octet 4 (``k0 mod 4`` = 3, step 39), and the pass stops until the
       write is acknowledged
   * - *E* = *T* + 128 + *m*
     - check cycle. ``s2`` is compared with ``s1``, and the slot is looked at
       when the codeblock needs a new one
   * - *E* + 1 + waits
     - last word write, request from *E* + 1 until acknowledged
   * - next cycle + waits
     - first word write. The cycle of its acknowledgement is the commit
       cycle *C*

*m* is 0 for a codeblock of two words and 1 plus its waits for one of three.
A wait is a cycle in which ``tc_fb_req`` is high and ``fsy_tc_fb_ack`` low.
Without waits the commit cycle is *T* + 130 for two words and *T* + 131 for
three. The job then ends, and the next bit can be taken in *C* + 1 (or
*T* + 65 after a rejection).

In the commit cycle the codeblock joins the piece. ``tc_evt_cb_ok`` (and
``tc_evt_cb_corr`` for a corrected one) is raised, the piece's count, CRC and
partial word are updated, and, when the codeblock opens a new piece,
``tc_slot_take[c]`` is raised together with the offer of the full piece if
there is one.

In the check cycle a mismatch of ``s2`` and ``s1`` means that a held bit or the
syndrome changed during the job. The codeblock is then rejected as in the
decision (cause ``REJECT``, ``tc_evt_cb_rej``). A new slot that is not free
abandons the CLTU in the check cycle, with ``tc_evt_cb_ok`` and
``tc_evt_abandon`` (see Pieces and offers). Otherwise the job goes on to the
writes.

``tc_fb_req``, ``tc_fb_addr`` and ``tc_fb_wdata`` are driven from the
decoder's registers and the channel's cause inputs only, never from
``fsy_tc_fb_ack`` or ``fsy_slot_free``. The decoder's outputs other than
``tc_abort_ack`` can depend on ``fsy_tc_fb_ack``, ``fsy_slot_free`` and the
cause inputs in the same cycle.

Budget
------

A wait adds one cycle to the job. Frame sync writes in at most two cycles of
any 32 (back-end specification, "Frame buffer port") and the decoder's
writes come next, so a codeblock's write requests, which lie within 29
cycles, meet at most two waits. The end work therefore takes at most

.. list-table::
   :header-rows: 1

   * - outcome
     - last job cycle, from *T*
   * - rejected in the decision
     - *T* + 64
   * - rejected or abandoned in the check
     - *T* + 128 + *m*, at most *T* + 131
   * - committed, two words
     - *T* + 130 + waits, at most *T* + 132
   * - committed, three words
     - *T* + 131 + waits, at most *T* + 133

which is inside the 150 cycles of the budget. A bit waits in its input
register at most for one job of the other channel and one cycle of channel
0's priority, 134 cycles, and at 255.75 kbit/s a channel gives a bit every
320 cycles. So with both channels at that rate and codeblocks ending together,
no bit waits more than 160 cycles and the input registers never overflow.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - result
   * - commit in mid-CLTU
     - cause ``COMMIT`` in the cycle of ``reg_commit_apply[c]``. A job of the
       channel is dropped and its codeblock discarded, and the open piece is
       offered in that cycle
   * - ``b63`` waiting in the input register in the first cycle of
       ``seq_abort[c]``
     - the bit is not taken, the codeblock is incomplete, and the CLTU ends
       in that cycle, with ``ABORT`` in TRACK and ``TRACK_LOSS`` otherwise
   * - abort during the job, the commit cycle included
     - the job is dropped, its request withdrawn in that cycle, and the
       piece offered with ``ABORT`` and without the codeblock. Words written
       before lie past the end of the piece or in a slot that was never taken
   * - abort in the decision or check cycle of a rejection
     - ``ABORT`` wins, no ``tc_evt_cb_rej``
   * - slot freed by ``dma_frame_done`` in the check cycle
     - ``fsy_slot_free`` is high, so the codeblock uses the slot
   * - both channels take their ``b63`` in the same cycle window
     - the bits are taken one per cycle, channel 0 first. The job of the
       first runs to its end, and the other channel's ``b63`` is taken in
       the cycle after, so its end work ends at most 134 + 133 cycles after
       its bit arrived
   * - one channel ends while the other's job runs
     - the ending channel's piece is offered in that cycle, and the job goes
       on
   * - an offer of each channel in one cycle
     - both ``tc_piece_valid`` bits pulse

Counters and status
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - event
     - counter
     - raised in the cycle in which
   * - ``tc_evt_cltu``
     - ``CNT_TC_CLTU``
     - the last bit of a start sequence is taken
   * - ``tc_evt_cb_ok``
     - ``CNT_TC_CB_OK``
     - an accepted codeblock commits, or is the codeblock that abandons its
       CLTU
   * - ``tc_evt_cb_corr``
     - ``CNT_TC_CB_CORR``
     - as ``tc_evt_cb_ok``, for a corrected codeblock
   * - ``tc_evt_cb_rej``
     - ``CNT_TC_CB_REJ``
     - a codeblock other than the exact tail is rejected, in the decision or
       in the check
   * - ``tc_evt_abandon``
     - ``CNT_TC_ABANDON``
     - a CLTU is abandoned for lack of a free slot
   * - ``tc_evt_empty``
     - ``CNT_TC_EMPTY``
     - a CLTU ends, for any cause, holding no slot

So the codeblocks delivered by a channel are ``CNT_TC_CB_OK`` less
``CNT_TC_ABANDON`` (one codeblock for each abandoned CLTU), less the
codeblocks of the open piece. A codeblock discarded by an end is neither
accepted nor rejected. ``tc_decode[c]`` is high while the context is in
DECODE, from the cycle after the start sequence's last bit is taken to the
cycle in which the CLTU ends, that cycle included. ``tc_invert[c]`` is the
polarity of the CLTU while ``tc_decode[c]`` is high, and 0 otherwise.

Upsets
------

The state of each context is two bits, one-hot for SEARCH and DECODE, and the
job's state is one-hot over its seven steps. In every cycle the decoder checks
each context and the job:

.. list-table::
   :header-rows: 1

   * - check
     - fails when
   * - context state
     - not exactly one of SEARCH and DECODE
   * - search count
     - above 16 in SEARCH
   * - slot
     - a slot held in SEARCH, or a slot held with no codeblock in the piece,
       or codeblocks in the piece without a slot
   * - piece counts
     - more than 146 codeblocks, or more corrected codeblocks than codeblocks
   * - job state
     - not exactly one step, a step count above 62 in the second pass or its
       middle word write, or a job whose channel is not in DECODE

The decoder's registers have the names below in either build, seen from the
top level (``gb_ttc_large`` or ``gb_ttc_small``). ``c`` is the channel, and
the small build has ``g_ctx[0]`` only. The upset tests flip these registers
from the testbench.

.. list-table::
   :header-rows: 1
   :widths: 46 8 46

   * - register
     - bits
     - content
   * - ``u_core.u_tc_dec.g_ctx[c].u_ctx.state``
     - 2
     - context state, 2'b01 SEARCH and 2'b10 DECODE
   * - ``u_core.u_tc_dec.g_ctx[c].u_ctx.count``
     - 6
     - bits taken in SEARCH (held at 16), or bits of the codeblock in DECODE
   * - ``u_core.u_tc_dec.g_ctx[c].u_ctx.slot_held``,
       ``u_core.u_tc_dec.g_ctx[c].u_ctx.slot_index``
     - 1, 1
     - the CLTU holds a slot, and which
   * - ``u_core.u_tc_dec.g_ctx[c].u_ctx.cb``,
       ``u_core.u_tc_dec.g_ctx[c].u_ctx.corr``
     - 8, 8
     - codeblocks and corrected codeblocks of the open piece
   * - ``u_core.u_tc_dec.g_ctx[c].u_ctx.held``
     - 64
     - search window or held codeblock, the newest bit in bit 0. After
       ``b63`` is taken, bit 63 holds ``b0``, and the job reads bit 63 as it
       rotates the register
   * - ``u_core.u_tc_dec.g_ctx[c].u_ctx.u_derand.copy0``, ``copy1``,
       ``copy2``
     - 8 each
     - derandomizer state, inverted (``gb_vote_reg``)
   * - ``u_core.u_tc_dec.u_job.state``
     - 7
     - job state, one-hot: bit 0 idle, 1 first pass, 2 second pass, 3 middle
       word write, 4 check, 5 last word write, 6 first word write
   * - ``u_core.u_tc_dec.u_job.step``
     - 6
     - step count of the passes
   * - ``u_core.u_tc_dec.u_job.chan_q``
     - 1
     - channel of the job
   * - ``u_core.u_tc_dec.u_job.synd``, ``u_core.u_tc_dec.u_job.synd_first``
     - 7, 7
     - syndrome being formed (``s1`` in the first pass, ``s2`` in the
       second), and ``s1`` kept for the second pass and the check

A failing check of a context, or of the job for the job's channel, raises
``tc_illegal`` and ``tc_fault[c]`` in that cycle and ends the channel's CLTU
with cause ``UPSET`` as above, and the context and job return to SEARCH and
idle at the end of the cycle. The core sends ``tc_fault[c]`` into the
channel's abort path (``SEU_ILLEGAL`` bit 14), so an abort follows and finds
the context already in SEARCH. A piece offered with cause ``UPSET`` whose
count failed the check is offered with 1 or 146 codeblocks, whichever is
nearer, so the DMA never reads past the slot, and its CRC then fails the
DMA's check.

The other upsets of the datapath are caught as follows. An upset of a held
bit before the codeblock's last bit counts as a channel error, because the
syndrome is formed from the held bits after ``b63``. An upset of a held bit
or of ``s1`` during the job makes ``s2`` differ from ``s1`` and rejects the
codeblock in the check, so no octet is formed from bits other than those
checked. The correction position is looked up from ``s1`` in every step of
the second pass rather than stored. The derandomizer state is voted every
cycle. Octets upset after the CRC is formed, in the job's word register, the
context's partial word or the frame buffer, are found by the DMA's CRC check
(buffer error). An upset of the job's CRC register fails that check as
well, so the piece is delivered marked bad. An upset of a step count that
stays in range changes which bits the second pass reads, and the syndromes
then differ in all but one case in 128.

Example
-------

A CLTU in SEC mode with the derandomizer on, normal polarity, carries 14
octets ``18 20 00 0D 00 C0 00 11 22 33 44 55 66 77``. Randomized and encoded,
it is sent as the bits (hex, first bit the MSB)::

    EB90                  start sequence
    E7199E57682906B2      codeblock 0
    E44EBA6BF457293A      codeblock 1
    C5C5C5C5C5C5C579      tail sequence

With ``b20`` of codeblock 0 received in error (``E719965768...``), its
syndrome is 0x79, which the table maps to position 20, so the codeblock is
corrected. Codeblock 1 has a zero syndrome and the tail is rejected with cause
TAIL. If this is the channel's first CLTU after the hard reset on channel 0,
the decoder raises ``tc_evt_cltu`` once, ``tc_evt_cb_ok`` twice and
``tc_evt_cb_corr`` once, and in the tail's decision cycle it offers one piece:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``tc_piece_bytes``
     - 14
   * - ``tc_piece_status``
     - 0x00019802 (2 codeblocks, channel 0, normal, last, cause TAIL, 1
       corrected, piece 0, CLTU 0)
   * - ``tc_piece_crc``
     - 0x0FB4
   * - slot words 0 to 3
     - 0x0D002018, 0x1100C000, 0x55443322, 0x00007766

Codeblock 0 is written as word 1 (0x0000C000) and then word 0,
and codeblock 1 (``k0`` = 7) as word 2, word 3 (octets 12 and 13 in lanes 0
and 1) and then word 1 again with octet 7 in lane 3.
