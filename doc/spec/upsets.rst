Single-event upsets
===================

The transponder must keep working through single-event upsets, and area is
the first cost, so we protect only state whose upset would persist because
nothing in the data path repairs it. Each class of such state gets the
cheapest scheme that restores service without the ground. The on-board
processor holds the golden copy of the configuration, so for registers a
detected error with an interrupt is enough, and software rewrites the word.

An upset of a sample in flight, an NCO accumulator, a loop integrator or a
pipeline register passes with the data. The loops, the decoder, the CRC or
the next search pass repair it, and a large code or carrier phase jump drops
lock so that the sequencer reacquires.

Classes of state
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 32 38

   * - state
     - protection
     - effect of one upset
   * - every writable register word, both copies of shadowed words, ring
       bases, sizes and read pointers
     - one parity bit per word, written with the word. The channel words
       are checked by a scrub, one word number a turn, and the others every
       cycle
     - a sticky error bit of the word group, the index of the first failing
       word and the ``PARITY`` interrupt, within one scrub period and one
       cycle for a channel word. The unit keeps running on the word as it
       is, and a rewrite clears the error. A parity error on a ring's base,
       size or read pointer halts the ring in the cycle it shows, as an AXI
       error does
   * - DMA write pointers, in-record burst addresses, owed-beat and
       outstanding-burst counts
     - three copies with a majority vote written back every cycle, and every
       burst checked against its ring's base and size before AW
     - none visible. An address outside the ring halts the ring and nothing
       is written
   * - sequencers, FFT arbiter and engine control, the control state of every
       shared unit and of the DMA, frame sync contexts, distance of the
       measurement queue's voted pointers, return-link frame state
     - a legal-value check on each state register. Every waiting state
       already has a limit
     - the unit returns to idle, the event is counted and raises the
       ``ILLEGAL_STATE`` interrupt, and the channel whose job was lost
       reacquires by itself. The DMA drains its owed AXI beats first
   * - 48-bit sample counter, measurement sequence number, drop count and
       queue pointers, code epoch counters, whole cycles of the Doppler phase,
       return-link held rate word and epoch count
     - three copies with a majority vote written back every cycle
     - none visible
   * - code generator LFSRs
     - the tracking and return-link generators are reloaded from their
       initial-state registers at every code epoch, the search's replay
       generator at every load
     - a wrong code for at most one code period
   * - frame buffer slots
     - the DMA recomputes the CRC-16 of each frame or telecommand piece as
       it reads the slot
     - a mismatch sets the buffer-error bit in the record's status and is
       counted, so software never takes a corrupted frame or piece as good
   * - TX frame FIFO
     - none, software writes each frame with its own FECF
     - a CRC failure on the ground
   * - NCO accumulators, loop integrators, FFT, Viterbi, search and
       weak-search memories, pipelines
     - none
     - repaired by the loops, the decoder, the CRC or the next pass

Register parity
---------------

Every writable word of the register block carries one parity bit, written
with the word. Both copies of a shadowed word are covered (the active copy
takes the parity of the shadow at a commit), and so are the ring bases, sizes
and read pointers.

Upsets arrive a few times a day, so a word need not be checked in every
cycle. The 34 words of each channel group are checked by a scrub that borrows
the register read mux whenever the bus leaves it free, and only the active
copies, which software cannot read, need a mux of their own. One parity tree
then serves a channel in place of 34. Against a check of every word in every
cycle this saved about 9,400 µm² of the register block in the large build and
1,800 µm² in the small one, whose channel has 28 words (``make synth``). The
scrub registers the word it takes from the mux and checks its parity in the
next cycle, to keep the bus address out of the parity tree's timing path. It
finds an upset within one scrub period and that one cycle, and the bus can
stretch the period to about twice its idle length. The global and return-link
words are few and narrow and keep a check in every cycle. The ring words
keep one too, because the DMA forms its AXI addresses from them and must halt
the ring in the cycle the upset shows, before a burst can use the wrong word.

The exact rules, the status layout and the numbering
of the words in each group are given under "Upset status" in the interface
document, and the halt of a ring and the restart of a halted
ring in the back-end specification.

Triplicated registers
---------------------

Each of these registers is held in three copies. In every cycle the logic
reads the bitwise majority of the copies, and the next value computed from
it is written to all three, so an upset of one copy is outvoted in the cycle
it appears and overwritten at the next clock edge. The paths are inside the
core.

Every voted register is an instance of ``gb_vote_reg``, which holds the
copies ``copy0``, ``copy1`` and ``copy2`` and puts out their vote. The next
value is formed once, outside the instance, and reaches all three copies
through the one ``next`` port. A synchronous clear is part of that value
too. Synthesis keeps the border of ``gb_vote_reg``, so no logic moves across
it and the copies cannot get next-state logic of their own.
``syn/seu_check.py`` checks this in the netlist of each build: the three
flops of every bit must load one net, traced back through buffers.

.. list-table::
   :header-rows: 1
   :widths: 48 14 38

   * - instances
     - bits
     - specified in
   * - ``g_ch[c].u_rx.u_trk.u_code.u_trk_epoch``
     - 32
     - Receive front end, "Upset protection"
   * - ``g_ch[c].u_rx.u_ddc.u_ddc_dop_cycles``
     - 32
     - Receive front end, "Upset protection"
   * - ``u_dma``: ``u_ring.g_ring[r].u_wptr``, ``u_ring.g_ring[r].u_iptr``,
       ``g_burst[b].u_bq_end``, ``g_burst[b].u_len``,
       ``u_bq_wr_ptr``, ``u_bq_rd_ptr``, ``u_len_wr_ptr``, ``u_len_rd_ptr``,
       ``u_len_count``, ``u_aw_offset``, ``u_aw_addr``, ``u_aw_words_left``,
       ``u_outstanding``, ``u_owed``, ``u_w_beat``
     - per pointer and count
     - Decoder, frame sync and DMA
   * - ``u_meas``: ``u_meas_time``, ``u_meas_seq_count``,
       ``u_meas_drop_total``, ``u_meas_queue_head`` and ``u_meas_queue_tail``
     - 48, 16, 32, 2 and 2
     - Measurement latch, "Upset protection"
   * - return link ``u_code.u_tx_hold_rate``, ``u_code.u_tx_hold_valid`` and
       ``u_code.u_tx_epoch``
     - rate word, 1 and 32
     - Return link, "Upset protection"
   * - return-link carrier ``u_tx_carrier.u_car_src``
     - 32
     - Return link, "Carrier", "Upset protection"

Legal-value checks
------------------

Every checked unit has the output ``<prefix>_illegal``, high for the one
cycle in which it finds an illegal value, and a shared unit also has
``<prefix>_fault[c]`` for each channel whose job it loses (see "Upset check
ports" in the unit boundaries). At the end of that cycle the unit is idle, or
the channel's context is cleared, so the pulse never lasts longer than one
cycle. The core ORs a channel's faults into ``core_fault[c]``, and the
sequencer then aborts and reacquires as after a loss of lock. The register
block sets the unit's bit in ``SEU_ILLEGAL``, counts the pulse in
``SEU_ILLEGAL_CNT`` and raises ``ILLEGAL_STATE``.

A check can only find a value outside the legal set. A flip from one legal
value to another is left to the limit of the state it lands in, or to the
lock detectors, as for any other stall.

.. list-table::
   :header-rows: 1
   :widths: 10 26 16 48

   * - bit
     - unit
     - prefix
     - specified in
   * - 0, 1
     - sequencers of channels 0 and 1
     - ``seq``
     - Tracking, "Upset protection"
   * - 2
     - FFT arbiter and engine control
     - ``fft``
     - FFT engine and frequency acquisition, "Upset check"
   * - 3
     - frequency acquisition
     - ``fqa``
     - below
   * - 4
     - N-segment search
     - ``srch``
     - below
   * - 5
     - weak search
     - ``weak``
     - Weak-signal search, "Upset check"
   * - 6
     - loop processor
     - ``loop``
     - below
   * - 7
     - Viterbi decoder
     - ``vit``
     - below
   * - 8
     - frame sync
     - ``fsy``
     - below
   * - 9
     - DMA
     - ``dma``
     - Decoder, frame sync and DMA
   * - 10
     - measurement latch
     - ``meas``
     - Measurement latch, "Upset protection"
   * - 11
     - return link
     - ``tx``
     - Return link, "Upset protection"
   * - 12
     - register block
     - ``reg``
     - interface document, "Upset status"
   * - 13
     - return-link carrier engine
     - ``car``
     - Return link, "Carrier", "Upset protection"

The checks of the shared receive units are described below. A channel index
register is also checked against the channel count, which only matters in the
small build, where its one bit can name a channel that does not exist. We
name the checks ``<prefix>_..._bad`` in the RTL, and synthesis keeps them by
these names.

N-segment search
~~~~~~~~~~~~~~~~

The job state ``srch_state`` takes IDLE (0), LOAD (1), FIRST (2), PASS (3)
and GAP (5), and the flag ``srch_busy`` must be set exactly in LOAD, FIRST
and PASS. The flag matters because the chip strobes follow it: a busy flag
lost in a pass would stop the pass for good. The codes 4, 6 and 7, a busy
flag that disagrees with the state, and a served or last channel beyond the
channel count are illegal (``srch_state_bad``). The phase register takes
every value of its two bits and needs no check, and the correlator and chain
are cleared at every job start.

An illegal value stops the job as an abort does: the state goes to IDLE, the
correlator and chain are cleared, and no strobe, slew or done reaches a
channel in that cycle. ``srch_fault[c]`` is raised for the served channel if
it still requests a search, or for every requesting channel if the served
index is out of range. An upset in an idle unit therefore faults no channel.

Frequency acquisition
~~~~~~~~~~~~~~~~~~~~~

All eight codes of ``fqa_state`` name a state, so we check the state against
a job flag and the job counters instead (``fqa_state_bad``). The flag
``fqa_job`` is set when the unit takes a grant and cleared when it returns to
IDLE, and must agree with the state. The counters must fit the state:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - state
     - illegal when
   * - CAPTURE
     - the samples taken are not the points written plus the one in flight
       (from its first multiplier step to its write)
   * - START, XFORM
     - the capture is not complete, or reads have been issued
   * - SEARCH
     - the capture is not complete, or every bin has returned with no peak
       result on its way
   * - INTERP, UPDATE
     - not every bin has returned
   * - REPORT
     - not every bin has returned, or the update flag is clear

The two shared multipliers are run by step counters of their own, which must
fit the state as well. ``cap_step`` counts the four cycles of a captured
sample (1 to 4) and rests at 0. The fraction search walks ``it_stage``
through SIDE, TEST, OFFSET and WEIGHT, with ``it_phase`` counting the cycles
of a test or of the weighted step, ``it_probe`` holding the bit of m under
test and ``it_j`` the passing m so far. They rest at SIDE, phase 0 and no
probe.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - register
     - illegal when
   * - ``cap_step``
     - above 4, or not 0 outside CAPTURE
   * - ``it_stage``, ``it_phase``, ``it_probe``
     - not at rest outside INTERP or in SIDE
   * - the same, in TEST
     - the probe is not exactly one bit, or ``it_j`` has a bit at or below
       the probe bit or is 32
   * - the same, in OFFSET and WEIGHT
     - a probe is set, ``it_j`` is above 32, or the phase is above 0 in
       OFFSET or above 2 in WEIGHT

A second flag, ``fqa_updated``, is set as UPDATE hands over to REPORT and
cleared as REPORT ends, and it must be set in REPORT and clear in every other
state. REPORT is the only state that sends results, so a flip into it from
XFORM, INTERP or UPDATE, which would send the Doppler update of the last job,
is caught, and so is a flip out of it.

An upset into a waiting state would otherwise wait for a capture, transform
or read that was never started, with the FFT engine owned. In the cycle of an
illegal value no write, start or read reaches the engine, and the state goes
to IDLE. ``fqa_fault`` names the channel of the last job, because the unit
cannot tell an upset of an idle unit from one that lost a job. The
sequencer's abort then releases the engine.

A few single flips still fit the flags and counters. START to XFORM, and
CAPTURE to XFORM after the last sample is taken but before it is written,
leave a transform that never starts, and the job waits until the sequencer's
limit ends it. XFORM to START starts nothing, because the engine refuses a
start while it runs. SEARCH to INTERP or UPDATE while the last bins are in
the pipeline (three cycles) finds the peak without those bins. Every phase of
a test is legal, so a flip of ``it_phase`` in TEST, or of a bit of ``it_j``
above the probe, can move the fraction unseen. A flip of ``cap_step`` from 1
or 2 to 3, or back, spoils one point of the capture.

Loop processor
~~~~~~~~~~~~~~

The engine runs a dump job through steps 0 to 24, or stops after step 12
when the dump does not end a loop interval, runs a half-dump job through
steps 0 to 5 and an aiding job through steps 21 to 24. A busy engine with a
step above 24, an aiding job below step 21, a dump job inside an interval
past step 12 or a half-dump job past step 5, ending an interval or aiding is
illegal, and so is a job or round-robin channel beyond the channel count
(``loop_state_bad``). The
engine goes idle, no sum, filter or lock detector is written in that cycle,
and ``loop_fault`` names the job's channel. The channel's sums and lock
counts are cleared when the sequencer leaves tracking.

Viterbi decoder
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - state
     - illegal when
   * - add-compare-select control (``acs_busy``, ``acs_issue``)
     - issuing while not busy, or busy and no longer issuing with the last
       butterfly neither in the pipeline nor finishing, or a channel beyond
       the channel count (``vit_acs_bad``)
   * - traceback (``tb_busy``, ``tb_reads_left``, ``tb_words_left``)
     - busy with the words left other than the reads left plus the read in
       flight, with no word left, or with more than 128, or a channel beyond
       the channel count (``vit_tb_bad``)
   * - symbol FIFO of each channel (``fifo_count``, pointers)
     - a count above 4, or a count other than the pointer distance
       (``vit_input_bad[c]``). The pointers are 3 bits wide for 4 entries,
       so a full FIFO and an empty one differ in them and the distance
       ``(fifo_wr_ptr - fifo_rd_ptr) mod 8`` equals the count in every bit
   * - output block count of each channel (``out_count``)
     - above 64 (``g_clear[c].out_bad``)

An illegal engine state puts that engine to idle, and every illegal value
restarts the affected channel's decoder context as a commit does. That
channel's ``vit_fault`` bit pulses. Every single flip of a FIFO count or
pointer is found, including a flip of the top bit of an empty count, which
would otherwise read as a full FIFO and decode four stale symbols.

Frame sync
~~~~~~~~~~

Each channel's context is checked every cycle (``fsy_ctx_bad[c]``). It is
illegal if the state is 3, the marker fill is above 32, the frame length is
outside 8 to 1,024 bytes, a frame is open in SEARCH or its bit count has
reached the frame length, or the marker bit count outside a frame in VERIFY
or LOCK is above 31. An illegal context restarts that channel's frame sync as
a loss of lock does, also resetting the frame length, so the partial frame is
dropped and counted in ``CNT_DROP_LOCK``, its slot is freed, and
``fsy_fault[c]`` pulses. The slot flags, pointers and offers, the telecommand
flag and CRC of an offer included, take every value of their bits and are not
checked.

DMA drain
---------

AXI cannot cancel a burst, so the DMA's recovery from an illegal state first
drains: it sends every owed W beat with WSTRB zero and the right WLAST, takes
every outstanding B response, and halts the rings that had records in flight
without moving their write pointers. Only then is it idle. The drain counters
are triplicated. The back-end specification gives the drain and its bound.

Generator reloads
-----------------

The tracking generators are reloaded from ``CH_CODE_INIT`` at every code
epoch and the search's replay generator at every load (Receive front end,
"Upset protection"). The return-link generators are reloaded from
``TX_CODE_INIT`` at chip 0 of every transmit code period (Return link,
"Upset protection"). An LFSR upset therefore gives a wrong code for at most
one code period.

Frame buffer CRC
----------------

The DMA recomputes the CRC-16 of each frame over the words it reads from the
slot for the record's payload, a single read of each word, so every byte
written to memory has been checked. When the result differs from the CRC that
frame sync found, the DMA sets bit 9, the buffer-error bit, of the frame
status in the record, counts the frame in ``SEU_BUF_ERR_CNT`` and raises
``BUF_ERROR``. The record's header is written after its payload, so the
status can carry the result (back-end specification, "Frame check"). The
frame is still delivered, so software sees the record and its status. A frame
that the DMA drops without reading it is not checked.

A telecommand piece is checked the same way against the CRC that the decoder
formed from the octets as it wrote them, so an upset of a stored octet, of
the decoder's partial word or of its CRC register gives the buffer-error bit
of the telecommand status word.

Status, counters and interrupts
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - meaning
   * - ``SEU_PARITY`` (0x028)
     - sticky group bits [4:0], first failing word [13:8] and group [18:16],
       valid bit 31
   * - ``SEU_ILLEGAL`` (0x02C), W1C
     - one bit for each checked unit, in the order of the table above
   * - ``SEU_ILLEGAL_CNT`` (0x030)
     - illegal values found, every pulse of every unit
   * - ``SEU_BUF_ERR_CNT`` (0x034)
     - frames whose slot failed the CRC recomputed by the DMA
   * - ``DMA_STATUS`` [10:8]
     - rings halted by the address range check
   * - ``DMA_STATUS`` [14:12]
     - rings halted by a parity error on their base, size or read pointer
   * - frame status bit 9
     - the frame buffer slot failed the recomputed CRC
   * - interrupt 20, ``PARITY``
     - a register word failed its parity check
   * - interrupt 21, ``ILLEGAL_STATE``
     - a state register held an illegal value
   * - interrupt 22, ``BUF_ERROR``
     - the DMA found a frame slot whose CRC no longer matches

Synthesis
---------

Synthesis joins registers that always hold the same value, and may fold a
check that it proves can never fire from reset. The list ``syn/seu_keep.txt``
names every register copy and every check by its instance path, and the
synthesis script keeps them. A pattern of the list that names nothing stops
the synthesis of that build.

The copies of a voted register share the logic of their next value because
of the design's structure, not because of a kept net. That logic lies
outside ``gb_vote_reg``, whose border synthesis keeps, so it can only reach
the copies through the ``next`` port. Without the kept border, synthesis
gave each kept copy its own next-state logic in some runs, which in the DMA
cost about half a square millimetre. ``make synth`` reads both netlists with
``syn/seu_check.py`` and fails if a copy lacks a flop in any of its three
copies, if the three flops of a bit do not load one net, or if a check net is
missing, tied to a constant or unread. A unit that adds copies or checks adds
its lines to the list.

The same list gives the protection columns of the area table that
``make synth`` prints for each build (parity, triplication, legal-value
checks, DMA drain and CRC). A class counts its listed registers and the logic
that feeds only them, and for copies the second and third copy with their
own logic, so the columns show what the protection adds to each unit.

Test plan
---------

Every upset is injected from the testbench alone: the testbench writes one
flipped bit into a register between two clock edges, at a seeded random
time, so the value holds for one cycle. No switch in the design serves the
tests. Outside the injected cycles a test fails on any ``<prefix>_illegal``
pulse, so every run without injection also shows that the checks stay quiet.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - upsets and checks
   * - ``srch_smoke``
     - a state bit and the busy flag in a pass, and a state bit of an idle
       unit; the pulse, the fault of the served channel only (none when
       idle), the return to idle, and a correct handoff on the next job
   * - ``freq_acq``
     - IDLE to SEARCH and to START after a job, CAPTURE to XFORM in a
       capture and XFORM to REPORT in a transform; the pulse, the fault, no
       FFT request in the illegal cycle, the engine free after the abort, no
       update from the upset job, and an exact update against the model on
       the next job
   * - ``loop``
     - a step bit in an interval-end job, a job inside an interval and an
       aiding job; the pulse, the fault of the job's channel, the other
       channel's results against the model, and tracking against the model
       after the restart
   * - ``viterbi``
     - the issue and busy flags, a traceback word count, a symbol FIFO count
       (also its top bit while the FIFO is empty), a FIFO read pointer and an
       output block count while both channels decode; the pulse, the fault,
       the idle engine, and a stream decoded bit for bit afterwards
   * - ``frame_sync``
     - the state, fill, length and bit count of a locked context in a frame;
       the pulse, the fault, the cleared context, the lock drop count, and
       every later frame and event against the model
   * - ``meas_latch``
     - one bit of one copy of the sequence number, drop count or a slot
       pointer, 300 times while records are taken, dropped and read; every
       record, snapshot, count and event against the model, and the copies
       agreeing again a cycle later
   * - ``chan_seq``, ``rx_upset``
     - sequencer registers, epoch and Doppler copies, generator reloads
       (Tracking and Receive front end)

The top-level tests run frames through the chain while they inject, and
together they must show that:

* a register word flip raises ``PARITY`` with the right group and word, and
  a rewrite clears it; a ring base flip halts the ring, and the AXI memory
  model sees no write outside any ring;
* an illegal state in a sequencer, the FFT arbiter, the Viterbi decoder,
  frame sync and the DMA each recovers within its stated bound, the event is
  counted once, and frames resume in order with nothing duplicated;
* the DMA state made illegal in mid-burst with the AXI checker on: owed
  beats are drained, no AXI rule is broken, and the affected rings halt with
  their pointers unmoved;
* a flip in any copy of a write pointer or burst address with frames flowing
  loses, repeats and misplaces no record;
* a transmit LFSR flip while freewheeling is gone by the next epoch, and a
  flip in one copy of the held rate word changes no chip;
* a flip in one copy of a triplicated counter changes no measurement record;
* a frame buffer bit flipped after the CRC check gives a record with the
  buffer-error status;
* a long run with no injection raises no upset event.

These top-level tests are written for the cases above:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - upsets
   * - ``top_seu_seq_large``
     - illegal states in the code search and in one channel's sequencer
   * - ``top_seu_fft_large``
     - the engine's transform size and run flag, and the arbiter's weak owner,
       while channel 1 acquires and channel 0 tracks, and an FLL owner set in
       the idle arbiter that only the hold limit ends
   * - ``top_seu_dma_drain_small``
     - the DMA state made illegal in mid-burst
   * - ``top_seu_dma_tmr_large``
     - one bit in each copy of every voted DMA register, both channels
       delivering
   * - ``top_seu_vote_small``
     - each copy of the voted counters, and the tracking code generator
   * - ``top_seu_tx_small``
     - the return-link generators and held rate while freewheeling
   * - ``top_seu_buf_err_small``
     - frame slot bits flipped after the CRC check
   * - ``top_seu_meas_small``
     - one bit in each copy of the measurement latch's sample counter,
       sequence number, drop count and queue pointers, four times each,
       inside bursts of register triggers that fill the queue, with frames
       flowing, and then all three copies of the head pointer, which makes
       the pointer distance illegal

The new logic also gets rows in the mutant table, so that a check weakened
by one fault must be caught by these tests.
