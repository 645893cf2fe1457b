Measurement latch
=================

The measurement latch (``gb_meas``) takes a picture of the whole receiver in
one clock cycle: the time, the code and carrier phase of every channel, their
lock and sequencer states and the code and carrier phase of the return link. Software
forms pseudo-range and Doppler from these pictures, so every field of one
record must refer to the same ADC sample. A record is taken on a periodic
epoch, on the external ``meas_trig`` pulse or on a write of ``MEAS_TRIG``.
It goes into a two-entry queue that the DMA empties into the measurement
ring (ring 2), and the last record taken stays readable over APB as
``MEAS_SNAP0`` to ``MEAS_SNAP18``.

The unit has two pipeline stages. In the detect cycle it decides whether any
trigger fires, and in the next cycle, the take cycle, it either latches every
field into the queue or drops the trigger because the queue is full. All
fields are registered at the end of the take cycle from the values on the
unit's inputs in that cycle.

Samples and the sample counter
------------------------------

We number cycles and samples as the front-end specification does. Cycle 0 is
the first cycle in which the core's internal reset is released, and sample
*s* is the ``adc_data`` value of cycle *s*. The 48-bit sample counter counts
clock cycles, one per ADC sample. It reads 0 in cycle 0 and *s* in cycle *s*,
and it wraps to 0 after 2^48 - 1 (about 39.8 days at 81.92 MHz). A channel
soft reset does not touch it.

A record taken in cycle *t* carries the counter value *t*, and every other
field is the value its source unit shows in cycle *t*. The channels' phase
outputs have no pipeline delay towards the pins (the front-end
specification, "Phase outputs and their latency"), so the latch needs no
compensation and the record gives the exact phase of sample *t*:

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - field
     - source in the take cycle *t*
     - meaning
   * - sample counter
     - own counter
     - *t*
   * - code epoch count, chip index
     - ``trk_code_epoch``, ``trk_code_chip``
     - prompt code phase of sample *t*, offset 0
   * - chip fraction
     - ``trk_code_frac`` bits 31:24
     - the same phase to 1/256 chip, truncated
   * - Doppler phase, integer and fraction
     - ``ddc_dop_phase`` bits 63:32 and 31:0
     - Doppler part of the carrier phase with which sample *t* is mixed,
       in cycles with 32 fraction bits, two's complement, offset 0
   * - Doppler word
     - ``ddc_doppler_fcw``
     - the Doppler step from sample *t* to *t + 1*
   * - sequencer state, code, carrier and frame lock
     - ``seq_state``, ``loop_code_lock``, ``loop_carr_lock``, ``fsy_lock``
     - the state in cycle *t*
   * - return-link chip index, fraction and epoch count
     - ``tx_code_chip``, ``tx_code_frac`` bits 31:24, ``tx_code_epoch``
     - code phase of DAC sample *t + 1*, offset +1
   * - return link slaved
     - ``tx_slaved``
     - the slave flag in cycle *t*
   * - return-link carrier phase, residue and followed word
     - ``car_phase``, ``car_residue``, ``car_src_word``
     - ``P``, ``r`` and ``D_src`` of cycle *t*, the phase that the DAC
       sample of cycle *t + 2* carries
   * - carrier flags
     - ``car_follow``, ``car_pending``, active ``TX_COH_CTRL.EN`` and ``CH``
     - the flags of cycle *t*

The prompt code phase of the sample in the record is therefore
``1023 E + n + f / 256`` chips, with ``E``, ``n`` and ``f`` the epoch count,
chip index and fraction fields, and software forms pseudo-range from it to
1/256 chip. The latch reads the code phase and none of the chip strobes, so
the strobe spacing does not matter to it, and a strobe that the tracking
channel holds after a slew (front-end specification, "Chip spacing") leaves
the phase of every sample as it is.

The return link shows in each cycle the phase of the DAC sample of the next
cycle (return-link specification, "Code NCO"), so its fields belong to DAC
sample *t + 1*. When it is slaved with no phase error left, that phase is the
slave channel's receive phase of ADC sample *t - 2*, which is the turnaround
delay of 3 samples that the return-link specification states. The latch
takes both as they are and applies no correction.

The lock bits and the state are flags rather than phases. They describe the
decisions the channel has made by cycle *t*, which rest on dumps that ended a
few chips earlier, and no offset applies to them.

Triggers
--------

Three sources can fire in a detect cycle *d*. The record is then taken in
cycle *d + 1*, so it refers to sample *d + 1*.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - source
     - fires in cycle *d* when
     - sample latched
   * - periodic
     - ``MEAS_CTRL.PERIODIC`` is 1 and ``count + 1 >= MEAS_PERIOD``
     - *s + k P* for the k-th epoch, with *s* the first cycle in which
       ``PERIODIC`` reads 1
   * - external
     - ``MEAS_CTRL.EXTERNAL`` is 1 and ``core_meas_trig`` is 1 in cycle *d*
       and was 0 in cycle *d - 1*
     - *m + 3*, with *m* the cycle at whose end ``meas_trig`` is first
       sampled high
   * - register
     - ``reg_meas_trig`` is 1
     - *d + 1*, which is *a + 2* for a ``MEAS_TRIG`` write whose access
       cycle is *a*

Periodic epoch
~~~~~~~~~~~~~~

A 32-bit period counter counts the samples since the last epoch. In every
cycle in which ``PERIODIC`` is 0 it is set to 0. In a cycle in which
``PERIODIC`` is 1, the epoch fires if ``count + 1 >= MEAS_PERIOD`` (compared
in 33 bits) and the counter returns to 0, and otherwise it goes up by 1.

If ``PERIODIC`` is first 1 in cycle *s*, the counter reads 0 there and the
first epoch fires in cycle *s + P - 1*, so the first periodic record latches
sample *s + P* and the next ones follow every *P* samples. For the reset
value of ``MEAS_PERIOD`` (81,920) that is one record per millisecond. With
``PERIODIC`` set by an APB write whose access cycle is *a*, *s* is *a + 1*.

``MEAS_PERIOD`` is compared in every cycle, so a new value applies at once.
If it is written below the current count plus one, the epoch fires in the
first cycle that sees the new value, and the counting restarts from there.
The shortest period is one sample, and 0 acts as 1, so either gives a
record in every cycle. Any period shorter than the time the DMA needs for one
record (21 beats and their responses) fills the queue, and the
triggers that find it full are dropped.

External pulse
~~~~~~~~~~~~~~

``meas_trig`` is asynchronous. It passes the core's two-flop synchronizer
(``gb_sync``), and the latch detects the rising edge of the synchronized
level ``core_meas_trig`` against its own copy of the previous cycle. The
copy follows the level whatever ``EXTERNAL`` holds, so enabling
``EXTERNAL`` while the pin is high takes no record, and the next rising edge
does.

If the pin is first sampled high at the end of cycle *m*, the synchronizer
output is high from cycle *m + 2*, the edge fires there and the record
latches sample *m + 3*. A pin edge close to a clock edge can be seen one
cycle later, so the latched sample is three or four samples after the one
during which the pin rose. The record's sample counter always gives the
sample that was actually latched.

The pulse must stay high for at least two clock periods (24.4 ns), and the
pin must stay low for at least two clock periods before the next rising
edge. A shorter pulse or gap can be missed. A level held high gives one
trigger.

Register trigger
~~~~~~~~~~~~~~~~

A write of 1 to ``MEAS_TRIG`` bit 0 gives a one-cycle pulse on
``reg_meas_trig`` in the cycle after the access cycle, like the other W1P
bits, so a write with access cycle *a* latches sample *a + 2*. The register
trigger does not depend on ``MEAS_CTRL``.

Triggers in one cycle
~~~~~~~~~~~~~~~~~~~~~

Triggers that fire in the same detect cycle make one record, and its word 1
has a bit set for every one of them (bit 16 periodic, 17 external, 18
register). Triggers in different detect cycles make different records, even
in consecutive cycles. For example, a ``MEAS_TRIG`` write whose pulse falls
in the cycle of a periodic epoch gives one record with bits 16 and 18 set,
and it is counted once in the sequence number or, if the queue is full, once
in the drop count.

The queue and the DMA
---------------------

The queue holds two records. ``meas_rec_valid`` is high while it holds at
least one, ``meas_rec_data`` is the oldest, and the record leaves the queue
at the end of a cycle in which ``meas_rec_valid`` and ``dma_meas_ready`` are
both high. Payload word *i* is bits ``32i + 31`` to ``32i`` of
``meas_rec_data``, so the DMA record is 84 bytes: the two header words and
19 payload words.

A take cycle that starts with two records in the queue drops the trigger,
even if the DMA takes a record in that same cycle. This keeps
``dma_meas_ready`` out of the take decision. A dropped trigger latches
nothing and leaves the snapshot and the sequence number alone. It adds one
to the 32-bit drop count (``MEAS_DROP_CNT``, wrapping) and gives a
``meas_evt_drop`` pulse, which raises interrupt 18 (``MEAS_DROP``). That bit
is also raised by the DMA when it drops a record of ring 2 for want of room
or for a halted ring, and those drops are counted in ``RING_DROP2``, not in
``MEAS_DROP_CNT``.

A record that is taken appears in the queue, on ``meas_snapshot`` and on
``meas_seq`` in the cycle after the take cycle, together with a one-cycle
``meas_evt_record`` pulse. Interrupt 16 (``MEAS``) comes later, from the DMA,
once the record is in memory.

Record fields
-------------

The layout is the one of the interface section "Measurement record". Bits
not listed there are 0. The fields that the tables above do not give are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - value
   * - trigger bits (word 1, bits 18:16)
     - the sources that fired in the detect cycle
   * - triggers dropped (word 14)
     - bits 15:0 of the drop count in the take cycle, so the drops before
       this record
   * - sequence number (word 15)
     - the number of records taken since reset, this one included, modulo
       65,536, so the first record after reset has 1
   * - channel in soft reset (bit 30 of word c+1)
     - ``seq_srst[c]``
   * - channel present (bit 31 of word c+1)
     - 1 for a channel of the build

A channel in soft reset is latched with bit 30 set and its code, carrier and
frame lock bits at 0, whatever the lock inputs show. ``seq_srst`` is the
channel's clear (``seq_chan_clear``), and the state and phase fields are
latched as the channel shows them during it, which the tracking
specification gives under "Soft reset". A channel that the build does not
have (channel 1 in the small build) has all five of its words at 0,
including the present bit.

Snapshot and sequence number
----------------------------

``meas_snapshot`` holds the record taken last, and ``MEAS_SEQ`` its sequence
number, which is also word 15 of the snapshot. Both read 0 after reset until
the first record is taken. The snapshot changes in one cycle, but software
reads it a word at a time, so it can see words of two records. To detect
this, software reads ``MEAS_SEQ``, then the snapshot words it needs, then
``MEAS_SEQ`` again. If the two values differ, a record was taken in between
and the words are read again. The sequence number would have to advance by
a whole multiple of 65,536 between the reads for a torn read to go unseen,
which takes at least 65,536 cycles.

The sequence number of the record header in the ring is the DMA's own count
of the ring's records modulo 256. It is not the one in word 15.

Reset
-----

A hard reset clears the sample counter, the period counter, the edge
detector, a trigger between detect and take, the queue, the snapshot, the
sequence number and the drop count. Records still in the queue are lost
without a drop count, as the interface section says for every record in
flight. ``meas_rec_valid`` is low during reset and in cycle 0, and the first
record can be taken in cycle 1 at the earliest. A channel soft reset changes
only that channel's fields, as given above.

Upset protection
----------------

The sample counter, the sequence number, the drop count and the two queue
pointers are each held in three copies. In every cycle the logic reads the
bitwise majority of the three copies, and the next value computed from it is
written to all three, so an upset of one copy is outvoted at once and
repaired at the next clock edge, and nothing of it is visible. Each register
is an instance of ``gb_vote_reg`` in ``u_meas``, with the copies ``copy0``,
``copy1`` and ``copy2``, named here by their path from the core
(``gb_ttc_core``):

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - instance
     - bits
     - value
   * - ``u_meas.u_meas_time``
     - 48
     - sample counter
   * - ``u_meas.u_meas_seq_count``
     - 16
     - sequence number (``meas_seq``, ``MEAS_SEQ``)
   * - ``u_meas.u_meas_drop_total``
     - 32
     - drop count (``meas_drop_count``, ``MEAS_DROP_CNT``)
   * - ``u_meas.u_meas_queue_head``
     - 2
     - head pointer, whose low bit is the slot of the oldest record, read by
       the DMA
   * - ``u_meas.u_meas_queue_tail``
     - 2
     - tail pointer, whose low bit is the slot the next record goes to

All of them reset to 0. A flip of one bit in any single copy, at any time,
changes no record, no snapshot, no ``MEAS_SEQ`` or ``MEAS_DROP_CNT`` value
and no event.

The queue keeps no count of its own. The pointers count modulo 4 over the two
slots, and the number of records held is their distance, ``(tail - head) mod
4``, so a full queue and an empty one differ in the pointers. The snapshot is
the slot before the tail, the one written last. For example, after reset both
pointers are 0 and the snapshot reads slot 1, which holds zeros. A record
taken then goes into slot 0 and moves the tail to 1, so the queue holds one
record and the snapshot reads slot 0.

A distance of 3 is illegal, and it can only come from upsets of two or three
copies of one pointer. The latch then gives a one-cycle ``meas_illegal``
pulse, holds ``meas_rec_valid`` low, moves the head to the tail at the end
of that cycle, which empties the queue and leaves the snapshot on the slot
written last, and drops a trigger taken in that cycle with the usual drop
count and pulse. The records that were in the queue are lost and are
reported only through ``SEU_ILLEGAL`` bit 10 and the ``ILLEGAL_STATE``
interrupt, and software sees the gap in the sequence numbers of the ring.
Upsets of several copies that leave the distance at 0, 1 or 2 are not found.

The period counter needs no copies, because an upset of it moves at most one
epoch: a count pushed up fires the epoch early and restarts the count, and a
count pushed down delays the epoch by less than one period. The trigger
pipeline and the record slots are not protected, and an upset there spoils
one record.

Checks
------

The bound checker ``gb_meas_chk`` asserts that the queue never holds more
than two records outside the recovery cycle of an illegal state, that the
pointer distance equals the records pushed and taken, that a record held on
``meas_rec_data`` does not change until the DMA takes it, that every take
cycle ends in exactly one ``meas_evt_record`` or ``meas_evt_drop`` pulse,
that no record is pushed into a full queue, and that a disagreement between
the three copies of any voted register is gone one cycle later.
