Decoder, frame sync and DMA
===========================

The back end turns each channel's soft symbols into AOS transfer frames in
system memory. Three shared units do it, each holding a small context per
channel. The Viterbi decoder (``gb_viterbi``) decodes the CCSDS rate 1/2,
K = 7 convolutional code. Frame sync (``gb_frame_sync``) finds the attached
sync marker (ASM), resolves the BPSK polarity, checks the AOS header and the
FECF and stores whole frames in the frame buffer. The DMA (``gb_dma``) writes
frames and measurement records into rings in memory over AXI4. A channel in
telecommand mode bypasses the first two. Its bits go to the telecommand
decoder (telecommand specification), which shares frame sync's slots, offers
and frame buffer port, so its CLTU pieces reach the DMA on the same path as
frames.

Rates
-----

A channel symbol is the coded symbol that symbol sync delivers, one per
spreading period of SF chips. At SF 12 the symbol rate is 255.75 ksym/s and
the decoded rate is half of it, 127.9 kbit/s. The decoder is sized for twice
that, 256 kbit/s decoded in both channels at once, so the figures below carry
a factor of two of margin.

Viterbi decoder
---------------

Code and trellis
~~~~~~~~~~~~~~~~

The encoder input bit at time k is ``b[k]``. The 7-bit word
``u = b[k]*64 + b[k-1]*32 + ... + b[k-6]`` holds the current bit in its MSB.
The two channel symbols of step k are sent in this order:

.. list-table::
   :header-rows: 1

   * - symbol
     - value
   * - first (G1)
     - parity(u AND 0x79), the 171 octal generator
   * - second (G2)
     - NOT parity(u AND 0x5B), the 133 octal generator, inverted

The encoder starts from all zeros in the testbench, but the decoder assumes
no starting state. The decoder state after step k is the 6-bit number
``S = b[k]*32 + b[k-1]*16 + ... + b[k-5]``, so the newest bit is the MSB.
Because both generators have odd weight, a stream of inverted symbols is
the valid code word of the inverted bits. The decoder therefore outputs the
inverted bits in that case, and frame sync corrects the polarity.

Soft input and branch metric
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A soft symbol ``s`` is 3 bits unsigned. 0 is the most confident channel bit 0
and 7 the most confident channel bit 1. Its hard decision is
``h = 1`` when ``s >= 4``, else 0, and its reliability is ``r = |2s - 7|``
(1, 3, 5 or 7). The cost of expecting code bit ``c`` is 0 when ``c = h`` and
``r`` otherwise. The branch metric of a transition is the sum of the costs of
its two symbols, 0 to 14. Smaller path metrics are better. This metric makes
the same decisions as the plain distance ``s`` or ``7 - s``, but a correct
path costs nothing at high SNR, which node sync relies on.

Add-compare-select
~~~~~~~~~~~~~~~~~~

For each step, the 32 butterflies are taken in order ``x = 0 .. 31``. The
butterfly reads the path metrics of the predecessors ``P0 = 2x`` and
``P1 = 2x + 1`` and writes the successors ``N0 = x`` (new bit 0) and
``N1 = x + 32`` (new bit 1). For successor bit ``b`` and predecessor bit
``d`` the transition word is ``u = b*64 + x*2 + d``. Each successor takes

``A0 = M[P0] + BM(u with d = 0)`` and ``A1 = M[P1] + BM(u with d = 1)``

and keeps the smaller. Its decision bit is 1 only when ``A1 < A0`` strictly,
so a tie always keeps ``P0`` and records 0.

Path metrics are 8-bit and wrap modulo 256. ``A1 < A0`` is evaluated as
bit 7 of ``(A1 - A0) mod 256``. The spread of the metrics never exceeds
6 x 14 = 84 and a sum adds at most 14, so this comparison is exact and a
model with unbounded integers makes the same decisions. All 64 metrics are
0 after a restart.

Traceback
~~~~~~~~~

Each step writes its 64 decision bits as one 64-bit word, bit ``s`` for
successor state ``s``. Each channel owns 256 words of the traceback SRAM,
organised as a ring of four blocks of 64 steps. Steps are numbered from 0
after a restart, and step ``t`` is in block ``t / 64``.

When step ``64n + 63`` has been written (block ``n`` complete, ``n >= 1``),
block ``n - 1`` is decoded. The traceback starts in state 0 after step
``64n + 63`` and walks back through the 128 steps ``64n + 63`` down to
``64(n - 1)``. At step ``t``, with ``S`` the state after that step, the
decoded bit is ``b[t] = S[5]`` and the state before the step is
``S' = (S[4:0] << 1) | decision_t[S]``. The bits found in block ``n`` are
only used to converge and are not output. The 64 bits of block ``n - 1`` are
then output in increasing ``t``. Block 0 of a restart is thus the first block
output, after step 127. Bits of an incomplete block stay in the decoder until
enough later symbols arrive.

Node sync
~~~~~~~~~

Symbols of a channel are paired in arrival order. After a restart the first
symbol is taken as G1. Node sync watches the growth of the best path metric
to check this pairing.

After each step the decoder finds ``best[t]``, the smallest of the 64 new
metrics by the same wrapped comparison as the add-compare-select, so it equals
the minimum that a model with unbounded metrics finds. It then adds
``best[t] - best[t-1]`` (0 to 14, taken modulo 256, with ``best[-1] = 0``) to
a growth sum ``G``. At the end of every window of
``S = 256 >> NODE_WINDOW`` steps (steps S-1, 2S-1 and so on after a restart)
it compares ``G`` with ``T = 224 >> NODE_WINDOW`` and then clears ``G``.
``NODE_WINDOW`` is ``CH_FRAME`` bits 25:24 (reset 0, so S = 256 and
T = 224):

.. list-table::
   :header-rows: 1

   * - result
     - action
   * - ``G < T``
     - ``vit_node_lock[c]`` is set
   * - ``G >= T``
     - ``vit_node_lock[c]`` is cleared and one symbol is slipped

A slip discards the first symbol after the pair of the step that ended the
window, so the pairing moves by one symbol. Metrics, traceback and block
numbering carry on unchanged, and bits decoded across a slip are not
meaningful. With the test quantizer below, a correctly paired stream grows by
at most about 210 per window at Eb/N0 = 2 dB and a mispaired stream by at
least about 226 at any Eb/N0 from -1 dB up, so pairing is resolved within
one or two windows at 2 dB and above.

Shorter windows resolve the pairing sooner but need a stronger signal, and
they suit the slow symbol rates. For example, at SF 2,046 a 256-step window
lasts 28 million cycles, while with ``NODE_WINDOW = 2`` (64 steps, T = 56) a
mispaired start is slipped after 7 million. The growth of either pairing
spreads more, relative to its mean, over a shorter window, so software should
shorten the window only for a strong signal.

Restart
~~~~~~~

A rate commit (``reg_commit_apply[c]``), a symbol-sync recovery
(``sym_resync[c]``) or an abort (``seq_abort[c]``) restarts channel ``c``. Its queued symbols, half-formed pair, metrics,
growth sum, window and step counters, pending traceback and undelivered
decoded bits are all discarded, ``vit_node_lock[c]`` is cleared and the
pairing returns to the first symbol that arrives afterwards. A step or
traceback of that channel that is in progress is finished without writing
anything back. A bit already presented on ``vit_bit`` stays there until it is
taken, because a valid output is never withdrawn. During an abort the
channel's symbols are ignored. The decoder acknowledges with
``vit_abort_ack[c]`` once nothing of the channel is in flight, and holds it
until ``seq_abort[c]`` falls.

A symbol whose ``sym_valid`` comes in the cycle of ``reg_commit_apply[c]`` is
discarded with the rest, and the new pairing starts with the symbol after it.
A commit in TRACK waits for the symbol boundary in cycle B and applies in B+1,
and the last symbol at the old rate, which ended at that boundary, arrives on
``sym_valid`` in B+1 as well. That symbol is therefore always dropped and
never becomes the first symbol of a new pair.

``sym_resync[c]`` comes one cycle after the ``sym_valid`` of the last symbol
that symbol sync counted before it gave up its edge (see Recovery without
frame lock in the tracking specification). That symbol is already queued and
is discarded with the rest, and no symbol of the channel can arrive in the
cycle of the pulse. The next symbols come only after the new edge search
locks, and the first of them is taken as G1.

Output
~~~~~~

Decoded bits leave on a valid and ready handshake. ``vit_bit_valid`` stays
asserted with a stable ``vit_bit_chan`` and ``vit_bit`` until
``fsy_bit_ready`` takes the bit. Bits of one channel are in order. When both
channels have bits waiting, the channels alternate bit by bit.

Schedule and sizing
~~~~~~~~~~~~~~~~~~~

One step of one channel takes 32 butterfly cycles plus 4 cycles of pipeline
fill and write-back. At the decoder's design rate of 256 kbit/s per channel a
step arrives every 320 cycles per channel, so two channels load the
add-compare-select 2 x 36 / 320 = 22.5 % of the time. At the signal's own top
rate of 255.75 ksym/s (a step every 640 cycles) the load is 11.3 %. A
traceback reads 128 words per 64 steps, two words per step, and has the
SRAM port whenever a step is not writing. Each channel's symbol FIFO holds
4 symbols against a worst-case wait of about 80 cycles, and an assertion
checks that it never overflows.

.. list-table::
   :header-rows: 1

   * - memory
     - build
     - size
   * - traceback SRAM
     - large
     - 512 x 64 single port
   * - traceback SRAM
     - small
     - 256 x 64 single port
   * - path metrics
     - both
     - flops, 64 x 8 bits per channel plus one 64 x 8 working set

Frame sync
----------

Frame sync takes one decoded bit per cycle, from either channel, and keeps a
context for each. ``fsy_bit_ready`` is always 1 outside reset.

Sync states
~~~~~~~~~~~

The ASM is 0x1ACFFC1D, sent MSB first. Each channel shifts every bit into a
32-bit register ``R`` (first bit ends in the MSB after 32 bits). The errors
against the marker are ``E0 = popcount(R XOR 0x1ACFFC1D)`` and against its
complement ``E1 = popcount(R XOR 0xE53003E2)``.

.. list-table::
   :header-rows: 1

   * - state
     - ``fsy_lock``
     - behaviour
   * - SEARCH
     - 0
     - after every bit, once 32 bits have arrived since the restart or the
       loss of lock, test ``E0 <= reg_search_tol`` (polarity 0), then
       ``E1 <= reg_search_tol`` (polarity 1). A hit starts a frame and enters
       VERIFY
   * - VERIFY
     - 0
     - one frame is received, then 32 bits are compared with the marker of
       the held polarity. ``E <= reg_check_tol`` enters LOCK, otherwise
       SEARCH
   * - LOCK
     - 1
     - one frame, then the marker check. A hit clears the miss count. A miss
       increments it, and when the count exceeds ``reg_flywheel`` the channel
       returns to SEARCH, otherwise it stays in LOCK and the next frame is
       taken anyway

A frame starts right after the 32nd bit of its marker, whether that marker
was hit or missed in LOCK. The bit that ends a failed check is not tested as
a search candidate, and the search counts its 32 bits afresh from the next
bit. ``fsy_polarity[c]`` is set at each search hit and kept otherwise.

Frame reception
~~~~~~~~~~~~~~~

The frame length ``L`` in bytes is ``reg_frame_len`` clamped to 8 .. 1,024
and latched when the frame starts. It counts the 6-byte AOS header and the
2-byte FECF, and not the marker. The ``8L`` frame bits are XORed with the
polarity and packed MSB first into bytes. Byte ``k`` of the frame is stored
in lane ``k mod 4`` (bits ``8(k mod 4) + 7 .. 8(k mod 4)``) of word
``k / 4`` of the frame's slot. Lanes past the end of the frame in the last
word are written as 0.

The FECF is CRC-16-CCITT with polynomial 0x1021, initial value 0xFFFF, no
reflection and no final inversion, over bytes 0 to ``L - 3``, sent high byte
first in bytes ``L - 2`` and ``L - 1``. The decoder runs the same register
over all ``L`` bytes, and the CRC passes when it ends at zero.

The header passes when ``reg_aos_check_en`` is 0, or when the transfer frame
version (bits 7..6 of byte 0) equals ``reg_aos_tfvn`` and the spacecraft ID
(bits 5..0 of byte 0 and 7..6 of byte 1) equals ``reg_aos_scid``. The VCID is
bits 5..0 of byte 1 and the VC frame count is bytes 2 to 4.

Frame status
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - CRC passed
   * - 1
     - header passed
   * - 2
     - polarity (1 = inverted symbols)
   * - 3
     - the marker before the frame was missed (flywheel)
   * - 7..4
     - bit errors of the marker before the frame, saturated at 15
   * - 8
     - channel
   * - 9
     - 0 from frame sync; the DMA sets it when the slot fails the CRC it
       recomputes (buffer error)
   * - 15..10
     - VCID
   * - 31..16
     - VC frame count, low 16 bits (bytes 3 and 4)

For the frame after a search hit the marker errors are those of the hit.

Frame outcomes
~~~~~~~~~~~~~~

Each channel has two slots of 1,024 bytes. A frame takes the channel's next
slot when it starts, and the slot after it becomes the next one. Offered
frames therefore use the slots alternately, and the DMA frees them in order.
A frame that is dropped or cut short gives its slot back at once, and that
slot becomes the next one again, so the following frame reuses it. If the
next slot is still held, the whole frame runs without storing. A slot freed
by ``dma_frame_done`` in the same cycle as a frame start is available to it.

The slots and their offers are kept in ``gb_fsy_slots``, which the
telecommand decoder uses as well. Only one of the two units fills a channel
at a time, chosen by the link mode (``CH_SF.TC_MODE``), and both take the
channel's next slot. Frame sync shows that slot to the decoder on
``fsy_slot_next[c]``, and ``fsy_slot_free[c]`` is high while it is free,
including the cycle in which ``dma_frame_done`` frees it. The decoder takes
it with a ``tc_slot_take[c]`` pulse, and the other slot becomes the next one
at once, because the decoder offers every slot it takes. The decoder closes a
piece with a ``tc_piece_valid[c]`` pulse that names the slot and carries the
piece's length, status word and CRC, and frame sync enters these into the
slot's offer state as it does for a kept frame. A channel's offers are
therefore in the order of its slots whichever unit filled them, and
``dma_frame_done`` frees the slots in the same order. For example, a CLTU of
200 codeblocks on channel 0 takes slot 0 with its first codeblock and slot 1
with codeblock 146, when piece 0 (146 codeblocks in slot 0) is offered, and
piece 1 follows in slot 1 when the CLTU ends.

At the last bit of a frame the checks are complete and exactly one of the
pulses ``fsy_evt_frame_ok``, ``fsy_evt_crc_fail`` or ``fsy_evt_hdr_fail`` is
raised. The CRC failure takes precedence, so ``hdr_fail`` means a good CRC
with a bad header. In the same cycle the frame's outcome is decided:

.. list-table::
   :header-rows: 1

   * - condition
     - outcome
   * - no slot
     - ``fsy_evt_drop_slot``, nothing offered
   * - check failed, ``reg_deliver_failed`` = 0
     - ``fsy_evt_drop_fail``, slot freed
   * - otherwise
     - offered to the DMA

A frame in progress that is cut short raises ``fsy_evt_drop_lock`` and frees
its slot, if it had one. That happens when ``seq_track[c]`` is low, when
``seq_abort[c]`` is high, at a rate commit that restarts the sync chain
(``reg_commit_apply[c]``) and at a symbol-sync recovery
(``sym_resync[c]``). In each case the channel's sync context returns to
SEARCH with nothing shifted in. While
``seq_track[c]`` is low or ``seq_abort[c]`` is high the channel's bits are
taken and ignored. An abort is acknowledged on ``fsy_abort_ack[c]`` the cycle
after it is seen, and held until ``seq_abort[c]`` falls. Frames that are
already complete are kept and delivered.

DMA handshake
~~~~~~~~~~~~~

A complete frame is offered with ``fsy_frame_valid``, ``fsy_frame_chan``,
``fsy_frame_slot``, ``fsy_frame_bytes`` (``L``), ``fsy_frame_status``,
``fsy_frame_crc`` and ``fsy_frame_tc``, held until ``dma_frame_ready``. A
telecommand piece is offered the same way with ``fsy_frame_tc`` set, its
octet count in ``fsy_frame_bytes`` and the decoder's CRC of its octets in
``fsy_frame_crc``. For a frame both are 0. Frames and pieces of a channel
are offered in order. When both channels have offers waiting, the channel
that was not taken last goes first. The DMA reads the slot and then returns
it with a ``dma_frame_done`` pulse naming the channel and slot.

The DMA hands a telecommand piece back with a ``dma_frame_wait`` pulse in the
cycle after it took the piece, when the piece's record does not fit its ring
(see Record sources). Frame sync then makes the piece the channel's next
offer again and loads no offer in that cycle. The piece's channel counts as
taken last, so the other channel's offer goes next if it has one, and the
same piece is offered again otherwise. A waiting piece is thus offered
every three cycles or so until its ring has room, and frames and pieces of
the other channel pass it meanwhile.

Frame buffer port
~~~~~~~~~~~~~~~~~

The frame buffer is one single-port SRAM of 32-bit words, 1,024 deep in the
large build and 512 in the small one. The word address is
``{chan, slot, word}`` with an 8-bit word index. The port serves three users
in a fixed order:

.. list-table::
   :header-rows: 1

   * - priority
     - request
     - served
   * - 1
     - frame sync's word write, the cycle after the word's last byte
     - always
   * - 2
     - decoder write, ``tc_fb_req`` with ``tc_fb_addr`` and ``tc_fb_wdata``
     - with ``fsy_tc_fb_ack`` in any cycle without a frame sync write
   * - 3
     - DMA read, ``dma_fb_req`` with ``dma_fb_addr``
     - with ``fsy_fb_ack`` in any cycle without a write, and the word comes
       back on ``fsy_fb_rdata`` with ``fsy_fb_rvalid`` one cycle later

Frame sync writes take at most two cycles in 32, so a decoder write waits at
most two cycles. The decoder writes at most three words per 64-bit codeblock,
so reads are never held off for long.
The small build drops the channel bit of both write addresses.

DMA
---

Rings
~~~~~

.. list-table::
   :header-rows: 1

   * - ring
     - contents
   * - 0
     - frames of channel 0
   * - 1
     - frames of channel 1 (large build only)
   * - 2
     - measurement records

Each ring has a base address ``reg_ring_base``, a size ``reg_ring_size`` in
bytes, the hardware write pointer ``dma_ring_wptr`` and the software read
pointer ``reg_ring_rptr``. Pointers are byte offsets from the base. The two
low bits of base, size and read pointer are taken as 0 by the DMA, and the
registers store them and read them back. The write pointer's two low bits are
always 0. Software must keep the read pointer below the size. The ring is
empty when the pointers are equal, and one word is always kept free, so the
room for a new record is

``free = (rptr - iptr - 4) mod size``

where ``iptr`` is the end of the last record started on the ring. ``iptr``
equals the write pointer when no record of the ring is in flight. A record of
``R`` bytes is written only if ``R <= free``. A ring smaller than 8 bytes
never takes a record.

Records
~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0
     - bits 15..0 payload length in bytes, bits 17..16 ring, bit 18 set for
       a telecommand piece, bits 23..19 zero, bits 31..24 sequence number
   * - 1
     - frame status word, telecommand status word (interface document,
       "Telecommand record"), or 0 for a measurement record
   * - 2 ..
     - payload

A frame's payload is ``L`` bytes, with frame byte ``k`` at byte ``8 + k`` of
the record (AXI byte lanes, so byte ``k`` is in ``wdata`` bits
``8(k mod 4) + 7 .. 8(k mod 4)``). It is padded with zero bytes to whole
words, so ``R = 8 + 4 * ceil(L / 4)``, 1,032 bytes at most. A telecommand
piece is laid out as a frame, with its octet count as ``L``, so its record
takes 1,032 bytes at most as well (1,022 octets). A measurement
payload is 76 bytes, word ``i`` being bits ``32i + 31 .. 32i`` of the 608-bit
``meas_rec_data``, so ``R = 84``. The sequence number counts the records
started on the ring since its last init, modulo 256, and is 0 for the first.

Record bytes go to ring offsets ``iptr``, ``iptr + 1`` and so on, modulo the
size, so a record can wrap past the end of the ring.

A frame or piece record is written payload first and header last, because
its status word carries the check of the payload read (see Frame check). A measurement
record is written in order. Software reads a record only once the write
pointer has passed it, which happens after the B response of its last burst,
so the order of the writes is not visible and every record has the layout
above.

Bursts
~~~~~~

A record is written as one or two runs of words, each in INCR bursts of
32-bit beats, cut at 16 beats, at a 4 KB address boundary and at the end of
the ring. A measurement record is one run of ``R / 4`` words from ring
offset ``iptr``. A frame record is two runs: first the payload, ``R / 4 - 2``
words from offset ``(iptr + 8) mod size``, then the two header words from
offset ``iptr``. Within a run, from ring offset ``o`` with ``n`` words of the
run left, the burst address is ``base + o`` and its length is the smallest
of ``n``, 16, ``(4096 - (base + o) mod 4096) / 4`` and ``(size - o) / 4``.
The next burst of the run starts at ``(o + 4 * length) mod size``. No burst
holds words of both runs.

For example a frame record of 40 bytes at offset 0x3FF8 of a 16 KB ring at
base 0x8000_0000 is written as eight payload beats at 0x8000_0000 and then
the two header beats at 0x8000_3FF8. An 84-byte measurement record at offset
0x3FF8 of the same ring is written as two beats at 0x8000_3FF8 and nineteen
at 0x8000_0000, the latter as a burst of sixteen and one of three.

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - ``awid``
     - 0
   * - ``awsize``
     - 2 (4 bytes)
   * - ``awburst``
     - 1 (INCR)
   * - ``awlock``
     - 0
   * - ``awcache``
     - 0011 (bufferable, modifiable)
   * - ``awprot``
     - 000
   * - ``wstrb``
     - 1111
   * - ``bready``
     - 1 outside reset

Up to 4 bursts are outstanding, counted from the AW handshake to the B
response. A burst's W beats are sent only after its AW handshake, in burst
order. The next record may start as soon as every burst of the current one
has been issued on AW and every word has been fetched, so its bursts can
overlap the current record's W beats and B responses. Because a drop is
decided when a record is taken, a drop pulse can come before the record pulse
of an earlier record of the same ring that is still waiting for B responses.

Record sources
~~~~~~~~~~~~~~

A record starts only while ``reg_dma_enable`` is 1 and ``reg_dma_stop`` is 0.
Frames come from frame sync and measurement records on
``meas_rec_valid``/``meas_rec_data`` (taken with ``dma_meas_ready``). When
both are waiting, they alternate. The order between rings is free, and each
ring's records are in order.

When a record is taken, its ring is checked before any word of a frame's
slot is read. If the ring is halted, its
``reg_ring_par_err`` bit is set or the record does not fit, the record is
dropped with a ``dma_evt_drop[r]`` pulse. A dropped frame's slot is returned
at once with ``dma_frame_done``. Otherwise ``iptr`` moves on by ``R`` and the
bursts are written. A frame's slot is returned when the last payload word has
been read from the frame buffer.

A telecommand piece is never dropped for lack of room, because a lost middle
piece would leave a CLTU in memory that looks whole but is short. When its
record does not fit, the DMA hands it back with ``dma_frame_wait`` in its
check cycle, returns to idle without an event and without returning the
slot, and takes the next record. The hand-back is decided in the first check
cycle even when a record of the same ring completes in it, since it raises no
event that could meet the record pulse. The piece waits in its slot, and the
other frame ring and the measurement ring go on (see DMA handshake). It is
written at the first check that finds room. While it waits, its channel
fills the other slot and then has none free, so the decoder abandons the
CLTU that needs the next slot (telecommand specification). A halted ring or
one with a parity error drops a piece as it drops a frame, and with
``reg_dma_enable`` clear or ``reg_dma_stop`` set pieces wait at frame sync
as frames do.

Frame check
~~~~~~~~~~~

The DMA reads each word of a frame's slot exactly once, for the payload of
the record, and runs the frame's CRC-16 over the ``L`` bytes of these same
words as they go to the W channel, with the same register as frame sync (the
FECF included, so an intact frame ends at zero). Every byte written is
therefore a byte checked. A slot upset before its word is read reaches both
the record and the check, and one after the read reaches neither.

The check is complete when the last payload word has been read, and only
then are the two header words fetched. If the frame's status says that its
CRC passed (bit 0) and the recomputed CRC is not zero, the slot has changed
since frame sync checked it. The DMA then sets bit 9
(``FRAME_STATUS_BUF_ERROR``) of the status word of the record and pulses
``dma_evt_buf_err`` once, in the cycle after the first header word is
fetched. A frame delivered with a failed CRC never gets the bit.

A telecommand piece has no FECF. The decoder runs the same CRC register over
the piece's octets as it writes them and offers the result, and the DMA's
register over the octets it reads must end at that value. Every piece is
checked, whatever its status word holds, and a difference sets bit 9
(``TC_STATUS_BUF_ERROR``) and pulses ``dma_evt_buf_err`` as for a frame. So
an octet upset in the slot, in the decoder's partial word or in its CRC
register reaches memory marked bad. For example, the 14 octets
``18 20 00 0D 00 C0 00 11 22 33 44 55 66 77`` give the CRC 0x0FB4.

A frame or piece that is dropped when it is taken, or whose record is
abandoned before its last payload word is read, is not fully read, so it is
not checked, gives no ``dma_evt_buf_err`` and is not counted in
``SEU_BUF_ERR_CNT``.

Completion and errors
~~~~~~~~~~~~~~~~~~~~~

Every record taken ends in exactly one of two pulses. ``dma_evt_record[r]``
is raised in the cycle the write pointer moves to the record's end, after the
B response of its last burst when every burst of the record returned OKAY.
``dma_evt_drop[r]`` is raised for the drops above and, after its last B
response, for a record that saw an error response or whose ring halted or was
initialised while it was in flight.

A B response of SLVERR or DECERR halts its ring. ``dma_ring_halted[r]`` is
set and ``dma_evt_error[r]`` pulses once, for the first error of the halt.
The write pointer stays where it was. A halted ring drops its new records but
the other rings carry on.

A ``reg_ring_init[r]`` pulse (software changed the ring's base or size) sets
the write pointer and ``iptr`` to 0, clears the halt and restarts the
sequence number. A record of that ring still in flight issues no further
burst, so that no burst mixes the new base or size with the old offset. It
finishes the bursts already on AW at the old addresses, as an abandoned record
does (see Upset protection), and is then counted as a drop. The ring is not
halted by it.

Upset protection
~~~~~~~~~~~~~~~~

The state whose upset would misplace records is kept in three copies, each
its own register, and the majority of the three is written back into all of
them in every cycle. A single upset therefore lasts one cycle and is never
seen outside. Each group is an instance of ``gb_vote_reg``, the voted
register of the whole design, with the registers ``copy0``, ``copy1`` and
``copy2``:

.. list-table::
   :header-rows: 1

   * - instance
     - width
     - content
   * - ``u_ring.g_ring[r].u_wptr``
     - 30
     - write pointer of ring r, in words
   * - ``u_ring.g_ring[r].u_iptr``
     - 30
     - end of the last record started on ring r, in words
   * - ``u_aw_offset``
     - 30
     - ring offset of the next burst of the record, in words
   * - ``u_aw_addr``
     - 30
     - address of the burst on AW, in words
   * - ``u_aw_words_left``
     - 9
     - words of the record not yet issued on AW
   * - ``u_queue.g_burst[i].u_bq_end``
     - 30
     - record end of the burst in entry i of the response queue
   * - ``u_queue.g_burst[i].u_len``
     - 5
     - length of the burst in entry i of the W queue
   * - ``u_queue.u_bq_wr_ptr``, ``u_queue.u_bq_rd_ptr``
     - 2
     - response queue pointers
   * - ``u_queue.u_len_wr_ptr``, ``u_queue.u_len_rd_ptr``, ``u_queue.u_len_count``
     - 2, 2, 3
     - W queue pointers and fill
   * - ``u_queue.u_w_beat``
     - 5
     - beat of the current W burst
   * - ``u_queue.u_owed``
     - 7
     - W beats owed to bursts put on AW
   * - ``u_queue.u_outstanding``
     - 3
     - bursts outstanding from AW to B

Synthesis must keep the copies apart. The read pointer, base and size come
from the register block, which checks their parity and raises
``reg_ring_par_err[r]`` from the cycle a word fails until it is rewritten.
The DMA halts the ring in the next cycle, sets ``dma_ring_par_halt[r]`` and
pulses ``dma_evt_error[r]`` unless the ring was halted already. A record of
the ring that still has bursts to issue is abandoned at once.

Every burst is checked against its ring before it is put on AW. Its length
must not be zero and its offset ``o`` must satisfy ``o + 4 * length <= size``.
A burst that fails is not issued, its record is abandoned, and the ring is
halted with ``dma_ring_range_halt[r]`` and one ``dma_evt_error[r]`` pulse.
With the offsets voted this takes two upsets in one cycle, or a ring resized
while a record is in flight.

An abandoned record issues no further burst. The bursts it has put on AW are
finished with the words already fetched and then with beats of ``wstrb``
zero, so every burst gets exactly its beats. Its slot is returned once the
reads in flight are back, and the record ends with one ``dma_evt_drop[r]``
pulse, after the B response of its last burst on AW, or at once if it has
none outstanding. The next record starts only after the owed beats have
gone.

The record state register is one-hot (idle, ring check, run and drain), so
any single upset gives an illegal value. The DMA then pulses
``dma_illegal`` in the next cycle, halts every ring whose ``iptr`` differs
from its write pointer, abandons the current record and enters the drain
state. There it issues no burst, sends every owed W beat with ``wstrb`` zero
and the right ``wlast``, takes every B response, and returns the frame slot
it holds. A beat already on the bus when the upset came keeps its data, as
AXI requires. Write pointers do not move, because the rings are halted, and
once nothing is owed and nothing is outstanding the DMA returns to idle. A
record whose last B response arrives in the cycle of the detection completes
normally.

The drain is bounded by the AXI slave. Let S be the longest stall of the
slave, that is the most cycles in a row for which it holds AWREADY or WREADY
low against a valid, or keeps BVALID low while a response is due. When
``dma_illegal`` pulses, at most 64 W beats are owed (four bursts of 16), at
most four B responses are due and at most one AW is pending, and each of
these 69 transfers takes at most S + 1 cycles. The DMA is idle two cycles
after the last one, so ``dma_idle`` is high at the latest 69 (S + 1) + 2
cycles after the cycle in which ``dma_illegal`` is high. The frame buffer
read in flight and the return of the held slot finish within the first two
cycles and do not add to this. A further upset during the drain pulses
``dma_illegal`` again, and the bound then counts from that pulse.

.. list-table::
   :header-rows: 1

   * - slave stall S
     - drain bound after ``dma_illegal``
   * - 0
     - 71 cycles
   * - 1
     - 140 cycles
   * - 2
     - 209 cycles

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - use
   * - ``reg_ring_par_err``
     - in
     - 3
     - a ring's base, size or read pointer fails its parity
   * - ``dma_ring_range_halt``, ``dma_ring_par_halt``
     - out
     - 3, 3
     - rings halted by the range check and by parity, for ``DMA_STATUS``
   * - ``dma_evt_buf_err``
     - out
     - 1
     - a frame or telecommand slot failed the recomputed CRC
   * - ``dma_illegal``
     - out
     - 1
     - the record state held an illegal value

Stop and idle
~~~~~~~~~~~~~

AXI cannot cancel a burst, so a hard reset in the middle of one leaves the
interconnect expecting W beats. The interconnect must be reset together with
``rst_n``, and software should quiesce the DMA first. Setting
``reg_dma_stop`` lets the current record finish all of its bursts and starts
no new one. ``dma_idle`` is 1 whenever no record is being written, no burst
is outstanding and no W beat is owed, so after a stop it rises once the last
B response is back and stays up. The AXI outputs drive no VALID during reset.

Test quantizer
--------------

The unit tests form soft symbols from a channel bit ``c`` and unit-variance
Gaussian noise ``n`` as ``s = clamp(floor(3.5 (y + 1) + 0.5), 0, 7)`` with
``y = (2c - 1) + sigma * n`` and ``sigma = sqrt(1 / (2 * 10^((Eb/N0 - 3.01) / 10)))``
for rate 1/2.
