Tracking
========

Tracking is built from three units. ``gb_symsync`` sits at the end of each
channel's tracking unit, finds the symbol edges in the despread chips and
turns each symbol into a 3-bit soft symbol for the Viterbi decoder.
``gb_loop`` is shared by the channels and closes the code and carrier loops
from the correlator dumps. ``gb_chan_seq`` is the per-channel state machine
that walks a channel from frequency acquisition through code search and
pull-in to tracking, and back again when lock is lost.

All arithmetic below is on integers. ``>>>`` is an arithmetic shift right
(rounding towards minus infinity), ``sat_n(x)`` clamps ``x`` to the range of
an ``n``-bit two's complement number, and ``sgn(x)`` is ``-1`` for
``x < 0`` and ``+1`` otherwise.

Symbol synchronization
----------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - port
     - dir
     - width
     - use
   * - ``reg_srst``
     - in
     - 1
     - channel clear, restarts symbol sync while high
   * - ``reg_commit_apply``
     - in
     - 1
     - one-cycle pulse when a commit changes the active SF, frame or AOS word, restarts symbol sync
   * - ``reg_sf``
     - in
     - 15
     - spreading factor in chips per symbol, taken as SF clamped to 12 to 30,690
   * - ``reg_sym_passes``
     - in
     - 3
     - ``CH_SF.SYM_PASSES`` of the active word, passes of the final search level
   * - ``seq_state``
     - in
     - 3
     - sequencer state, symbol sync runs in PULL_IN and TRACK only
   * - ``loop_carr_lock``
     - in
     - 1
     - carrier lock, the edge search waits for it in PULL_IN
   * - ``trk_desp_valid``
     - in
     - 1
     - one despread chip, at least 4 cycles after the one before (26 or 27
       in use)
   * - ``trk_desp_i``, ``trk_desp_q``
     - in
     - 5
     - despread prompt chip, odd levels -15 to +15
   * - ``sym_boundary``
     - out
     - 1
     - one-cycle pulse in the cycle after the last chip of a symbol
   * - ``sym_valid``, ``sym_soft``
     - out
     - 1, 3
     - soft symbol, 1 cycle after its ``sym_boundary``
   * - ``sym_lock``
     - out
     - 1
     - symbol timing found to one chip
   * - ``reg_frame_len``
     - in
     - 11
     - ``CH_FRAME.LEN`` of the active word, frame length in bytes
   * - ``reg_resync``
     - in
     - 4
     - ``CH_FRAME.RESYNC`` of the active word, limit of the recovery
   * - ``fsy_lock``
     - in
     - 1
     - frame lock of the channel, from frame sync
   * - ``sym_resync``
     - out
     - 1
     - one-cycle pulse, the edge is dropped and the search runs again

Only ``trk_desp_i`` is used. The Costas loop puts the data on the I arm, so
the Q chips carry noise only.

Restart and chip position
~~~~~~~~~~~~~~~~~~~~~~~~~

Symbol sync is restarted by ``reg_srst``, by ``reg_commit_apply`` and in
every cycle in which ``seq_state`` is neither PULL_IN nor TRACK. A restart
clears every item of state listed below (the chip position, the edge, the
refinement level and its histogram, a level decision in progress, the symbol
sum, the mean magnitude and ``sym_lock``). Chips that arrive while a restart
is active are ignored.

In PULL_IN the edge search is also held while ``loop_carr_lock`` is low. The
hold clears the edge, the level, the histogram, a decision in progress and
``sym_lock`` as a restart does, but the chip position, the symbol sum and the
boundaries go on, because the loop dumps on those boundaries. The symbol in progress when the hold
begins is not sent, and after the hold the first search level waits for
position 0, as the later levels wait for theirs. The carrier phase at the handoff is
arbitrary, so until the carrier loop locks the data can sit on the Q arm, and
a histogram of I-arm noise passes the ``H/8`` test as easily as one of true
transitions. At SF 12 and 3 dB chip SNR such a search picked an edge six chips
off, and only the recovery described below would have searched again.

Each accepted chip gets a position ``p`` from 0 to SF-1. The first chip after
a restart has position 0, and positions then count up and wrap from SF-1 to
0. The symbol edge ``e`` (0 after a restart) is the position of the first
chip of a symbol. A symbol boundary follows the chip with position
``(e - 1) mod SF``, so with ``e = 0`` the first boundary follows the chip at
position SF-1.

Symbol sync takes SF as ``reg_sf`` clamped to 12 to 30,690, so a value below
12 counts as 12 and one above 30,690 as 30,690. Software can write any 15-bit
value, and an upset can change the active copy. Without the clamp an SF of 0
would give no boundary at all, and a commit in TRACK, which waits for
``sym_boundary``, would never apply, not even the commit that repairs the
value. The tracking channel's dumps at ``DUMP_LEN`` 0 follow these boundaries,
so they keep coming as well. SF below always means the clamped value.

An upset of the active SF changes SF without a restart, so the chip position
or the stored boundary position ``(e - 1) mod SF`` can then lie at or beyond
the new SF-1. A chip at position SF-1 or above is followed by position 0, and
a stored boundary position of SF or more counts as SF-1, so the next boundary
comes within SF + 1 chips. The edge search may stall until the repair commit
restarts it.

A commit in TRACK still waits as long as no despread chips arrive, which
happens only while the code rate (``reg_code_fcw`` plus the loop's offset) is
0. The loops then see no dumps either and would keep their lock, so the
sequencer ends TRACK as after a loss of lock once the prompt code phase
(``trk_code_chip``) has not moved for 2^20 cycles (12.8 ms, about 39,000
chip periods at the nominal rate). The commit then applies at once, because
the channel is no longer in TRACK.

Every accepted chip is processed in three steps, in this order:

#. The chip is added to the symbol sum ``D``.
#. If the chip is at position ``(e - 1) mod SF``, with ``e`` as it stood
   before this chip, a boundary occurs (see below).
#. The chip is given to the edge search, which may end a level and move
   ``e`` and set ``sym_lock``. At the chip rates in use the change takes
   effect from the next chip (see the decision timing below).

Edge search
~~~~~~~~~~~

The edge is found by a transition histogram that is repeated at finer
resolution until a slot is one chip (about 1/16 symbol per level otherwise
leaves the dump up to 6% of a symbol off at high SF).

A level works on a window of ``span`` chips starting at position ``b``. The
window is cut into ``S`` slots. With ``q = span >> 4`` and
``r = span & 15``, ``S = 16`` and slot ``k`` has ``q + 1`` chips for
``k < r`` and ``q`` chips otherwise. When ``span < 16``, ``S = span`` and
every slot has one chip. Slot ``k`` therefore starts at offset
``o(k) = k*q + min(k, r)`` in the window.

Level 0 covers the whole symbol, ``b = 0`` and ``span = SF``, and its window
is cyclic. A later level is centred on the previous level's edge estimate
``e'`` with ``w = q' + (r' != 0)`` (the widest slot of the previous level),
``span = 2w`` and ``b = (e' - w) mod SF``.

For each slot we sum ``trk_desp_i`` over the slot's chips to give ``s_k``.
When a slot ends, its sign ``s_k < 0`` is compared with the sign of the
slot before it. A difference adds one to histogram bin ``k``:

* Bins 1 to S-1 compare slot ``k`` with slot ``k-1`` of the same pass
  through the window.
* At level 0 only, bin 0 compares slot 0 with the last slot of the previous
  pass. The first pass of a level has no previous slot, so bin 0 is not
  counted in it.

A level at a later stage waits for the first chip at position ``b`` after
the level begins and then counts every pass through the window. Chips
outside the window are ignored by the search. A level ends with the chip
that ends its ``H``-th pass. The winner ``k*`` is the bin with the largest
count, the lowest ``k`` on a tie. If its count is below ``H/8`` the
histogram is cleared and the level is repeated with the same window,
because without transitions there is nothing to learn. Otherwise the edge
moves to ``e = (b + o(k*)) mod SF`` and, if ``span <= 16``, the search stops
and ``sym_lock`` is set. Otherwise the next level begins with the first
chip after the decision.

Every level whose span is above 16 counts ``H = 64`` passes. The final
level, the one with ``span <= 16`` (at SF 12 the only level), counts
``H_f = 64 * 2^min(SYM_PASSES, 4)`` passes, so 64, 128, 256, 512 or 1,024.
``SYM_PASSES`` is ``reg_sym_passes`` (``CH_SF`` bits 18:16), and
values 5 to 7 count as 4. The ``H/8`` test of the final level uses its own
count, ``H_f/8``. More passes at the final level make a lock on a wrong chip
rarer at low chip SNR, and the lock takes correspondingly longer. A commit
that changes ``SYM_PASSES`` changes the active ``CH_SF`` word, so it restarts
symbol sync.

In the unit, ``H = 2^HIST_LOG2`` and ``H_f = 2^(HIST_LOG2 + min(SYM_PASSES,
4))``. The product has ``HIST_LOG2 = 6``, and the unit tests run with
``HIST_LOG2 = 4``. A histogram bin has ``HIST_LOG2 + 5`` bits, enough for
1,024 passes. The pass count is tested as at or past the level's last pass,
because an upset of ``SYM_PASSES`` can lower the limit below a count already
reached. The level then ends with the next pass.

The levels for a few spreading factors are:

.. list-table::
   :header-rows: 1

   * - SF
     - spans of the levels
   * - 12
     - 12
   * - 100
     - 100, 14
   * - 2,046
     - 2,046, 256, 32, 4
   * - 30,690
     - 30,690, 3,838, 480, 60, 8

Decision timing
~~~~~~~~~~~~~~~

The winner of a level is found over several cycles after the level's last
chip, because a 16-way maximum followed by the offset and wrap arithmetic does
not fit in one clock cycle. With the last chip in cycle ``c``:

.. list-table::
   :header-rows: 1

   * - cycles
     - step
   * - ``c + 1``
     - the last transition is added to the histogram
   * - ``c + 2`` to ``c + 17``
     - the 16 bins are scanned one a cycle from bin 0, also when ``S < 16``,
       keeping the first largest count and ``b + o(k)`` of its slot
   * - ``c + 18``
     - the edge is wrapped to ``e = (b + o(k*)) mod SF``
   * - ``c + 19``
     - the next base ``e - w`` is formed
   * - ``c + 20``
     - the base is wrapped, and ``e``, the next window, the level and
       ``sym_lock`` are written

So the decision takes 20 cycles, and a chip in cycle ``c + 21`` or later sees
its result. At the chip rates in use, one chip every 26 or 27 cycles, the next
chip comes in cycle ``c + 26`` or later, so the new edge takes effect from the
next chip, as in the steps above. The histogram is emptied by the scan.

The tracking channel keeps chips at least 4 cycles apart (front-end
specification, "Chip spacing"), so up to five chips (in cycles ``c + 4`` to
``c + 20``) arrive during a decision. They are counted for the chip
position, the symbol sum and the boundaries with the old edge and the old
``sym_lock``, and the search ignores them. The search also ignores a chip in
cycle ``c + 1``, which no channel gives. In that cycle the decision has not
started yet, and the chip would otherwise open a pass that the next level
then takes over from a stale slot. So at any spacing no chip of cycles
``c + 1`` to ``c + 20`` enters the search, and the bound checker flags chips
closer than 4 cycles. A level that waits for position ``b`` starts with the
first chip at ``b`` from cycle ``c + 21`` on. For
example, at SF 12 with a chip every 4 cycles, a level 0 that is repeated
because its winner was below ``H/8`` misses the pass that would start with the
chip in cycle ``c + 4`` and begins one symbol later.

A restart, the PULL_IN hold and the recovery pulse win over a decision in
progress. They clear it with the rest of the search state, and no part of its
result is written.

Choice of the pass count
~~~~~~~~~~~~~~~~~~~~~~~~

The reset value of ``CH_SF.SYM_PASSES`` is 1, so the final level counts 128
passes. We chose it with the model's edge search alone (``make
symsync-passes``) at SF 12 and -18 dB chip SNR, with the chip statistics of
``make target-symsync``, over 20,000 restarts for every value. A lock is
wrong when it ends more than one chip off the true edge. The requirement is
at most 1 wrong lock in 200 restarts, and 1 is the smallest value whose 95 %
upper bound (one-sided, Clopper-Pearson) meets it. At this SNR no level was
repeated, so every search locked after exactly as many symbols as its final
level has passes.

.. list-table::
   :header-rows: 1

   * - ``SYM_PASSES``
     - passes of the final level
     - wrong locks
     - rate
     - 95 % upper bound
     - lock time (symbols, mean and worst)
   * - 0
     - 64
     - 864 of 20,000
     - 4.3 %
     - 4.6 %
     - 64
   * - 1
     - 128
     - 38 of 20,000
     - 0.19 %
     - 0.25 %
     - 128
   * - 2
     - 256
     - 0 of 20,000
     - 0
     - 0.015 %
     - 256
   * - 3
     - 512
     - 0 of 20,000
     - 0
     - 0.015 %
     - 512
   * - 4
     - 1,024
     - 0 of 20,000
     - 0
     - 0.015 %
     - 1,024

At higher SF the levels before the final one keep 64 passes, and a wrong
edge that comes from one of them is not helped by ``SYM_PASSES``. In the same
model runs at -18 dB (``make symsync-passes SYMSYNC_SCAN_SF=2046
SYMSYNC_SCAN_TRIALS=400``), 2 of 400 searches at SF 2,046 ended more than one
chip off at every value from 0 to 4, up to 12 chips off. At SF 30,690 (40
searches a value) the counts were 2, 1, 0, 0 and 0 for ``SYM_PASSES`` 0 to 4,
at most 3 chips off. At the reset value a search without repeated levels takes
320 symbols at SF 2,046 and 384 at SF 30,690.

Soft symbols
~~~~~~~~~~~~

At a boundary the symbol sum ``D`` (22 bits signed) is taken and cleared.
``D`` normally covers SF chips, but the symbol in which the edge moves can
be shorter or up to 2*SF-1 chips long.

The mean magnitude ``A`` (24 bits unsigned) is updated at every boundary as
``A <- A + |D| - (A >> 4)``, after the soft symbol has been formed from the
old value ``M = A >> 4``. With ``u = -D``, the soft symbol is the number of
``k`` in -3..3 for which ``4u >= k*M``. This is ``clamp(4 + floor(4u/M), 0,
7)`` for ``M > 0``: 0 is a confident positive prompt (channel bit 0) and 7 a
confident negative one (channel bit 1). For example, with ``M = 100`` a sum
of ``D = -30`` gives ``4u = 120`` and soft symbol 5. With ``M = 0`` the
result is 7 for ``D <= 0`` and 0 otherwise.

A soft symbol is sent on ``sym_valid`` only for a symbol that began after
``sym_lock`` was set. The flag is taken at each boundary from ``sym_lock``
before step 3, so a symbol that began before the final level ended is never
sent. ``A`` runs from the restart on, so it has settled by the time of lock.

Recovery without frame lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The edge search stops at lock, and at low SNR it can stop on a wrong edge. At
SF 12 and -18 dB chip SNR about 4 % of searches end more than one chip off at
``SYM_PASSES`` 0 and about 0.2 % at the reset value, up to 6 chips off. Each
soft symbol then mixes two channel symbols, the decoder gets little but noise,
and frame sync never locks. So symbol sync doubts its edge when the channel
has tracked for a while without frame lock, and searches again.

We count the soft symbols sent on ``sym_valid`` in TRACK, in periods of one
frame with its marker. With ``L`` the frame length ``reg_frame_len`` clamped
to 8 .. 1,024, as frame sync clamps it, a period is

``P = 2 * (8L + 32) = 16L + 64`` coded symbols,

from 192 at ``L = 8`` to 16,448 at ``L = 1,024`` (the reset value). The
limit ``R`` is ``reg_resync`` (``CH_FRAME.RESYNC``, reset 8), and ``R = 0``
turns the recovery off. The channel gives symbol sync ``R = 0`` while the
active ``CH_SF.TC_MODE`` is set, because a telecommand channel never reaches
frame lock. Two counters hold the count, the symbols ``s`` of the
current period and the periods ``n`` already complete, both 0 after a hard
reset. In every cycle:

#. The count is held at ``s = n = 0`` in a cycle in which any of these is
   true: ``R = 0``, ``seq_state`` is not TRACK, ``sym_lock`` is low,
   ``fsy_lock`` is high, a restart of symbol sync is active (``reg_srst``,
   ``reg_commit_apply``), or ``sym_resync`` is high.
#. Otherwise a cycle with ``sym_valid`` high counts one symbol. If
   ``s = P - 1`` a period ends and ``s`` returns to 0, else ``s`` is
   incremented. If a period ends with ``n = R - 1``, ``n`` returns to 0 and
   ``sym_resync`` is high in the next cycle, else a period end increments
   ``n``.

So ``sym_resync`` follows the ``R * P``-th symbol of an unbroken run of
counted symbols, one cycle after that symbol's ``sym_valid`` and three cycles
after the chip that ended it. At the reset values that is 131,584 symbols,
0.51 s at SF 12 and 88 s at SF 2,046, so at high SF software may want a
smaller ``RESYNC``. The tests ``s = P - 1`` and ``n = R - 1`` are made as
``s >= P - 1`` and ``n >= R - 1``. They differ only after an upset of the
active ``CH_FRAME`` word lowers ``L`` or ``R`` without a commit, and then the
counters stop at the new limit instead of running on and wrapping.

In the cycle of ``sym_resync`` symbol sync drops its edge exactly as the
PULL_IN hold does (see Restart and chip position). The edge returns to 0, the
level, the histogram and ``sym_lock`` are cleared, and the symbol in progress
is not sent. The chip position, the symbol sum, the mean magnitude ``A`` and
the boundaries go on, and the new level 0 waits for position 0. Chips are at
least four cycles apart, so no chip arrives in the cycle of the pulse (three
cycles after the chip that ended the symbol), and the first chip after it
already meets the new search. In a chip-level model the
recovery is one hold applied after the chip that ended the ``R * P``-th
counted symbol and before the next chip.

``sym_resync`` also restarts the channel's context in the Viterbi decoder and
in frame sync, in the same cycle and with the same effect as a rate commit
(see Restart in the decoder specification). The symbol sent in the cycle
before the pulse is already queued in the decoder and is discarded with the
rest. The register block counts the pulse in ``CNT_RESYNC``.

``sym_lock`` is low from the cycle after the pulse, so the count stays at 0
until the new search locks, and ``R`` full periods run again from that lock.
A search that finds a wrong edge again is dropped again. The time from a
wrong-edge lock to the restarted search is therefore ``R * P`` symbols plus
the part of a symbol until the first counted boundary, and the new search
takes what a search takes after the PULL_IN hold, at least ``H_f`` symbols.
``make target-symsync`` runs 200 restarts at SF 12 and -18 dB chip SNR with
the reset values and takes every lock more than one chip off into TRACK
without frame lock. A run with 3 shards (``LOW_SNR_SHARDS``), 201 restarts,
gave no such lock. Such locks are too rare at the reset value to measure the
recovery, so the target runs a second batch with ``SYM_PASSES`` 0 and the
other values at reset. It gave 4 such locks in 201 restarts, every one
dropped 131,584 symbols (514.5 ms) after the wrong lock and locked within
one chip 64 symbols (0.25 ms) after the pulse. The time from there to frame
lock is not measured at this level.

Other events meet the recovery as follows.

* A rate commit restarts symbol sync and holds the count in the cycle of
  ``reg_commit_apply``. A commit in TRACK applies in the cycle of a
  ``sym_valid`` (see the decoder's restart rules), so a commit that meets the
  ``R * P``-th symbol wins and no pulse follows. A restart in the cycle of
  ``sym_resync`` does not withdraw the pulse. It is sent and counted, and both
  restarts act together.
* Nothing is counted in PULL_IN, where frame sync does not run, so the
  edge-search hold of PULL_IN never meets the recovery. Counting starts with
  the first symbol sent in TRACK, whether ``sym_lock`` was set in PULL_IN or
  in TRACK.
* Frame lock holds the count at 0. After frame sync loses lock, ``R`` full
  periods run again before the edge is doubted.
* A loss of lock in TRACK takes the channel out of TRACK, which holds the
  count and restarts symbol sync. A pulse due from the last cycle in TRACK is
  still sent.
* The channel clear of a soft reset restarts symbol sync and holds the
  count, and no pulse follows it. ``CNT_RESYNC`` keeps its value through a
  soft reset, like the other ``CNT_*`` counters. A hard reset clears the
  counters, the pulse and ``CNT_RESYNC``.
* ``RESYNC`` is part of the rate register ``CH_FRAME``, so a new limit takes
  effect at a commit, and since that commit changes the frame word it also
  restarts the sync chain and the count.

Loop processor
--------------

Ports
~~~~~

Channel ``c`` of every vector is at ``[c*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - port
     - dir
     - width
     - use
   * - ``reg_loop0``, ``reg_loop1``, ``reg_loop2``
     - in
     - 32
     - loop registers, fields below
   * - ``seq_state``
     - in
     - 3
     - loop active in PULL_IN and TRACK
   * - ``seq_abort``
     - in
     - 1
     - abort, clears the channel's context
   * - ``reg_sf``
     - in
     - 15
     - applied ``CH_SF``
   * - ``reg_dump_len``
     - in
     - 10
     - applied ``CH_TRK.DUMP_LEN``
   * - ``ddc_doppler_fcw``
     - in
     - 32
     - current Doppler word
   * - ``trk_dump_valid``
     - in
     - 1
     - correlator dump
   * - ``trk_dump_half``
     - in
     - 1
     - the dump is a half dump (early and late only)
   * - ``trk_early_i`` ... ``trk_late_q``
     - in
     - 24
     - signed E, P and L sums of the dump
   * - ``loop_dop_wr_valid``, ``loop_dop_word``
     - out
     - 1, 32
     - new Doppler word
   * - ``loop_code_valid``, ``loop_code_offset``
     - out
     - 1, 32
     - new signed code-rate offset, added to the nominal code FCW
   * - ``loop_code_lock``, ``loop_carr_lock``
     - out
     - 1
     - lock detectors
   * - ``loop_abort_ack``
     - out
     - 1
     - abort acknowledge

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 10 22 10 44

   * - register
     - bits
     - field
     - reset
     - use
   * - LOOP0
     - 11:0
     - ``DLL_GAIN``
     - 0x240
     - DLL gain
   * - LOOP0
     - 23:12
     - ``FLL_GAIN``
     - 0
     - FLL gain
   * - LOOP0
     - 27:24
     - ``DUMP_SHIFT``
     - 0
     - right shift of the dump sums
   * - LOOP0
     - 30:28
     - ``DUMPS_LOG2``
     - 3
     - 2^n dumps per loop interval
   * - LOOP0
     - 31
     - ``FLL_TRACK``
     - 0
     - keep the FLL term in TRACK
   * - LOOP1
     - 11:0
     - ``PLL_GAIN_P``
     - 0x880
     - PLL proportional gain
   * - LOOP1
     - 23:12
     - ``PLL_GAIN_I``
     - 0x440
     - PLL integral gain
   * - LOOP1
     - 28:24
     - ``ERR_SHIFT``
     - 8
     - extra right shift of the errors, after scaling by the prompt power
   * - LOOP1
     - 31:29
     - ``POWER_AVG``
     - 0
     - averaging of the scaling power over about 2^n intervals
   * - LOOP2
     - 15:0
     - ``AID_RATIO``
     - 23,404
     - chip rate over RF carrier, times 2^24
   * - LOOP2
     - 19:16
     - ``CODE_LOCK_TH``
     - 8
     - code lock threshold
   * - LOOP2
     - 23:20
     - ``CARR_LOCK_TH``
     - 11
     - carrier lock threshold
   * - LOOP2
     - 27:24
     - ``LOCK_IN``
     - 15
     - net good intervals to declare lock, in fours, minus one
   * - LOOP2
     - 31:28
     - ``LOCK_OUT``
     - 3
     - net bad intervals to drop lock, in fours, minus one

A gain field holds an 8-bit mantissa ``m`` in
bits 7:0 and an exponent ``x`` in bits 11:8, and the gain applied to an error
``e`` is ``g(e) = (e*m) << x``. The loop registers are rate registers, so a
change takes effect at a commit.

``AID_RATIO`` is set by software for each channel's band, because the RF
carrier is not known to the block. For example, 3.069 Mcps on a 2.2 GHz
carrier gives ``round(3.069/2200 * 2^24) = 23,404``, and on 8.4 GHz it gives
6,129.

Per dump
~~~~~~~~

A dump is used only while the channel is active (see below), and the first
whole dump that arrives after the channel becomes active is discarded. The
correlators began that dump before activation, so it can cover hundreds of
chips, most of them at the code phase before the handoff, against 12 chips
for a normal dump at SF 12. Its power would then outweigh the rest of the
first interval and set that interval's PLL and FLL errors on its own. The
discarded dump adds nothing to the sums, does not count towards the interval
and is not kept as the previous prompt.

Each of the six sums of a used dump is scaled first,
``x' = sat_16(x >>> DUMP_SHIFT)`` with the ``DUMP_SHIFT`` in force in the
cycle the dump arrives, giving ``EI``, ``EQ``, ``PI``, ``PQ``,
``LI`` and ``LQ``. ``PI0`` and ``PQ0`` are the scaled prompt of the previous
used dump. The dump adds to six interval sums, each 42 bits signed:

.. list-table::
   :header-rows: 1

   * - sum
     - added per dump
   * - ``SE``
     - ``EI*EI + EQ*EQ``
   * - ``SL``
     - ``LI*LI + LQ*LQ``
   * - ``SP``
     - ``PI*PI + PQ*PQ``
   * - ``SN``
     - ``PI*PI - PQ*PQ``
   * - ``SC``
     - ``PI*PQ``
   * - ``SX``
     - ``sgn(PI0*PI + PQ0*PQ) * (PI0*PQ - PQ0*PI)``

The first used dump has no previous prompt and adds nothing to ``SX``. The
previous prompt is then the one of the last used dump, across interval ends.

A half dump (``trk_dump_half``) closes only the early and late sums, at the
middle of a symbol while symbol sync has no lock (front-end specification,
"Correlators"). A used half dump adds ``EI*EI + EQ*EQ`` to ``SE`` and
``LI*LI + LQ*LQ`` to ``SL`` and nothing else, and marks the interval. It does
not count towards the interval, never ends one and is never the previous
prompt. Dumps are discarded after activation up to and including the first
dump that is not a half dump, so the discarded part covers the handoff slew
whichever kind of dump comes first.

The split is there for data that changes sign in every symbol, such as the
acquisition sequence ahead of a CLTU. Until symbol sync's edge search ends,
its boundaries sit wherever its chip count started, so every dump then
straddles a transition at the same place. The coherent parts of the early,
prompt and late sums cancel together, and what is left of ``SE - SL`` is a
partial correlation of the code one chip off, which walks the code away from
the peak. With the split, at least half of each symbol's chips lie in an
early and late sum without a transition, and that half holds the
discriminator on the peak. The prompt still spans the whole dump, but the
tracking channel gives it with the second half's sign flipped when that
makes it larger (front-end specification, "Correlators"). The plain sum of a
symbol whose transition sits at chip k of 12 keeps ``|12 - 2k|`` chips of
amplitude, and nothing at k = 6, so with the plain sum the carrier cannot
lock near k = 6 and the code test fails for k from 4 to 8. The larger of the two sums keeps at least 6
chips at every k, and all 12 when there is no transition or it sits at the
half. The choice does not change the sign-free terms the loop forms (SP, SN,
SC and SX are the same for a prompt and its negative). Without a signal it
raises the mean prompt power of a dump by about half, which only makes the
code test pass on noise a little more often before symbol lock. Once symbol
sync locks, dumps are whole again and the prompt is the plain sum.

A handoff slew takes effect 352 cycles, about 13 chips, after the sequencer
enters PULL_IN. At SF 12 the discarded dump ends about 12 chips after
activation, so the first used dump can still hold a chip at the old phase.
That costs a little prompt power in the first interval and nothing else.

Per interval
~~~~~~~~~~~~

The used dump that is the ``2^DUMPS_LOG2``-th since the channel became active
or since the last interval end ends an interval. Half dumps are not counted. After its sums have been
added, the errors are scaled by the prompt power, so that a set of gains
gives the same loop bandwidths at every spreading factor and signal level.
The scaling power ``A`` (42 bits, not negative) is ``SP`` at the first
interval after the channel becomes active and
``A <- A + ((SP - A) >>> POWER_AVG)`` at every later one, so with
``POWER_AVG = 0`` it is the interval's own ``SP``. Let ``b`` be the bit length
of ``A`` (0 for ``A = 0``, and ``floor(log2(A)) + 1`` otherwise), and

* ``s = max(0, b + ERR_SHIFT - 23)`` for the carrier errors
* ``s_c = max(0, b + ERR_SHIFT - 22)`` for the code error, and ``s`` in an
  interval marked by a half dump

The FLL error is also referred to a dump of 1,023 chips, because the phase
that the carrier turns between two dumps grows with their spacing. Let ``L``
be the channel's dump length, which is ``DUMP_LEN`` (``reg_dump_len``) when
that is not 0 and smaller than the SF (``reg_sf``), and the SF otherwise. Let
``n`` be the bit length of ``L`` (10 for 1,023 chips), and

* ``u = max(0, n - 10)``, a further right shift of the FLL error for dumps
  longer than 1,023 chips
* ``v = max(0, 10 - n)``, a left shift of the FLL term for shorter dumps

Because only bit lengths matter, ``n`` is also the smaller of the bit lengths
of ``DUMP_LEN`` and SF, or that of SF when ``DUMP_LEN`` is 0. The errors are
then

* ``e_code = sat_16((SE - SL) >>> s_c)``
* ``e_pll = sat_16(SC >>> s)``
* ``e_fll = sat_16(SX >>> (s + u))`` in PULL_IN, and in TRACK when
  ``FLL_TRACK`` is set, otherwise 0.

With ``ERR_SHIFT = 8`` the scaled power ``A >>> s`` lies in 16,384 ..
32,767, and so does ``SP >>> s`` while the signal level is steady, so a phase
error of φ radians gives ``e_pll`` of about 16,384·φ to 32,768·φ. The code error is taken one bit coarser. Near lock
``(SE - SL)/SP`` is about ``4(1 - δ)τ`` for a code error of τ chip at early
and late spacing δ, so at the reset spacing ``e_code`` is about 17,000·τ to
34,000·τ and stays below saturation over the whole half-chip that the
search can leave. A finer scale saturates near 0.1 chip, and the DLL then
closes a handoff error at a fixed slow rate. For example, an
interval with ``SP = 1,000,000`` (``b = 20``) and ``SC = 50,000`` gives
``s = 5`` and ``e_pll = 1,562``, whatever the dump length was. An interval
with ``A = 0`` (no signal at all) is not scaled.

In an interval marked by a half dump, each symbol's early and late powers
come in two halves, which add up to about half the power of one whole dump,
so the code error takes the carrier's shift ``s``, one bit finer, and keeps
the scale of whole dumps. The code test of the lock detector (below) takes
the sums as they are. Its early and late signal terms are then about half
those of whole dumps and its noise terms the same, so without noise it
passes within about 0.37 chip of the peak at the reset spacing instead of
0.22 chip. Before symbol lock code lock can therefore be declared up to
about 0.37 chip from the peak, and the DLL goes on pulling the code in. At
low SNR the test keeps the noise terms of whole dumps, so it passes as
often as with whole dumps, and a channel in TRACK whose symbol sync restarts
(a commit of a rate register, or the recovery without frame lock) keeps code
lock until the dumps are whole again.

At weak signals the prompt power of single intervals varies widely. Scaled by
its own ``SP``, an interval with a power dip gives a code step several times
the usual size. Averaging ``A`` over several intervals keeps the steps in
proportion to the signal.

The carrier filter keeps a frequency integrator ``F`` (48 bits signed, 16
fraction bits of a Doppler word LSB) and the code filter keeps none:

* ``F <- sat_48(F + g_PLL_I(e_pll) + (g_FLL(e_fll) << v))`` in an interval
  where the FLL runs, and ``F <- sat_48(F + g_PLL_I(e_pll))`` in one where it
  is held
* ``W = sat_32((F + g_PLL_P(e_pll)) >>> 16)``, the new Doppler word
* ``O = sat_32((g_DLL(e_code) >>> 7) - ((W*AID_RATIO) >>> 24))``, the new
  code-rate offset

The FLL is held in an interval that passes the carrier test, and in every
interval while the carrier detector (see "Lock detectors") has its lock bit
set or its count above 0. The carrier test is the one of the detector, made
on the same interval's sums whatever the lock bit holds, and the detector's
bit and count are the ones left by the channel's previous interval. With the
bit clear, a count above 0 means that more intervals have passed than failed
since the count last stood at 0, so the FLL runs freely only while the
intervals mostly fail, which is while the carrier is still far off in
frequency.

Once the PLL holds the phase, the FLL term carries nothing but its noise. At
-40 dB chip SNR the interval noise of ``e_fll`` amounts to about 120 Hz rms
of frequency, and an ``FLL_GAIN`` of 0x6C0 turns a single failing interval
into a step of the Doppler word of about 20 Hz rms, up to 56 Hz in the runs.
At this level single intervals still failed the test now and then with the
Doppler word within 5 Hz of the carrier, and while the lock bit waited for a
balance of 16 intervals such steps threw the PLL out of lock again and
again. Holding the
term on the detector's count as well keeps it off through these single
failures. At the reset ``FLL_GAIN`` of 0 nothing changes.

The shift ``v`` is applied to the FLL term and not to ``e_fll``, because
at short dumps the interval noise of ``SX >>> s`` is already several hundred
and a left shift would saturate ``e_fll`` on noise alone. With the scaling,
``L * 2^(v-u)`` lies between 512 and 1,023 chips, so one ``FLL_GAIN`` takes
out the same fraction of the frequency error per interval within a factor of
two at every SF and dump length. For a gain ``G = m << x`` that fraction is
about ``2π * P * L * 2^(v-u) * G / (R_c * 2^16 / Δ)``, where ``P`` is the
scaled prompt power (16,384 to 32,767), ``R_c`` the chip rate and ``Δ`` the
Doppler word LSB (81.92 MHz / 2^32). With an ``FLL_GAIN`` of 0x640 (4,096) that
is 3 to 6 % per interval for dumps of 12 chips and 4 to 8 % for dumps of
1,023 chips. For example, at SF 12 with dumps of 12 chips (``n = 4``,
``v = 6``), a 100 Hz error gives ``e_fll`` of about 60 and moves ``F`` by
``(60*64 << 6) << 6``, which is 240 Doppler word LSB or 4.6 Hz.

The DLL term keeps 7 fraction bits, so the reset ``DLL_GAIN`` (64 << 2)
gives about 2 code-rate LSB per unit of ``e_code``. With intervals of about
100 chips (eight dumps at SF 12) that closes 2 to 4 % of the code error
per interval, so a quarter-chip handoff error falls below 1/16 chip within
about 50 intervals (1.6 ms at SF 12). The loop gain per interval grows with
the interval length, so longer dumps or more dumps per interval need a
smaller ``DLL_GAIN``.

``W`` is written on ``loop_dop_word`` with ``loop_dop_wr_valid`` and ``O`` on
``loop_code_offset`` with ``loop_code_valid``, both pulses in the same cycle.
Then every interval sum is cleared.

Signs follow the DDC's mixing. The prompt rotates as the difference of the
received alias frequency and the NCO frequency, so a positive ``e_pll`` or
``e_fll`` raises the Doppler word. A positive ``e_code`` (more early power
than late) means the received code is ahead, so it raises the code rate. The
IF alias is spectrally inverted, so a positive Doppler word is a negative RF
Doppler, and that is why the aiding term is subtracted.

Lock detectors
~~~~~~~~~~~~~~

At each interval end, before the sums are cleared, the code test is
``8*SP >= CODE_LOCK_TH*(SE + SL)`` and the carrier test is ``16*SN >=
CARR_LOCK_TH*SP`` (the narrowband ``cos 2φ`` against ``CARR_LOCK_TH/16``).
Neither needs a divider. With the reset thresholds code lock wants the
prompt power at least as large as the early and late powers together, and
carrier lock wants the phase error below about 23 degrees.

Noise lowers the ``cos 2φ`` estimate by the factor ``ρ/(ρ + 1)``, where ρ is
the prompt SNR of one dump. At SF 12 and -18 dB chip SNR ρ is about 7 dB, so
a perfectly locked carrier reads about 0.84, and single intervals fall below
the threshold often: 6 % of them at the reset ``CARR_LOCK_TH`` of 11 (0.69)
and 15 % at 12 (0.75). A detector that wants a run of passing intervals
then rarely declares lock. The detectors count the balance instead.

Each detector has a lock bit and a 6-bit counter, both cleared when the
channel becomes active. At each interval end the counter moves by one:

* While the bit is clear, a passing interval counts up and a failing one
  counts down, but not below 0. The bit is set when the count reaches
  ``4*(LOCK_IN + 1)``.
* While the bit is set, a failing interval counts up and a passing one counts
  down, but not below 0. The bit is cleared when the count reaches
  ``4*(LOCK_OUT + 1)``.

The counter is cleared whenever the bit changes. A commit that lowers
``LOCK_IN`` or ``LOCK_OUT`` below the count already reached flips the bit at
the next interval that would count up. Lock therefore needs a
majority of passing intervals and loss a majority of failing ones. For
example, with ``LOCK_IN`` 0 the bit is set after four passing intervals in a
row, and also after pass, pass, fail, pass, pass, pass (counts 1, 2, 1, 2, 3,
4). With the reset values lock takes at least 64 intervals and loss at
least 16, which is 41,000 cycles at SF 12 once the signal has gone.

The carrier detector's bit and counter also hold the FLL, as given in "Per
interval".

Settling after lock
~~~~~~~~~~~~~~~~~~~

Carrier lock tests the phase error only, so the phase can pass the test while
the carrier loop is still pulling in the frequency error that frequency
acquisition leaves, up to ±156 Hz. The loop must not enter TRACK in such a
swing, because the FLL is off there and the swing then drops carrier lock.

At SF 12 the reset ``FLL_GAIN`` is 0, so the carrier loop is a plain PLL. The
FLL compares dumps only 12 chips apart, whose phase moves by 0.004 rad at
156 Hz, and its error is noise-dominated at weak signals. At -18 dB chip SNR
the interval noise of ``e_fll`` is about 1,500 against about 80 for a 156 Hz
error (about 170 at 0 dB). With an ``FLL_GAIN`` of 0x640 that noise moves the
Doppler word by about 120 Hz rms per interval, and most pull-ins at -18 dB
then never settle. The PLL alone handles the ±156 Hz at every SNR, but its
transient overshoots, and the phase can pass the carrier test for a balance
of 16 intervals while the frequency is still more than 100 Hz off. The reset
``LOCK_IN`` of 15 asks for a balance of 64 passing intervals, which outlasts
the transient, so TRACK is entered only once the frequency has mostly
settled.

As a linear estimate, let θ be the phase error and ε the frequency error in
radians per interval. Per interval θ becomes ``(1 - K_P)θ + ε`` and ε becomes
``ε - K_I θ``, where at SF 12 and the middle of the scaled power range
``K_P ≈ 0.046`` and ``K_I ≈ 0.0014``. The poles then have a magnitude of
0.978, a time constant of 44 intervals, and a damping of about 0.6. From
156 Hz to 20 Hz is about two time constants. The non-linear Costas detector
and the factor of two in the scaled power make the real figure longer.

The table gives the times from ±156 Hz with a Doppler rate of 300 Hz/s,
counted in intervals from the start of PULL_IN. At SF 12 they come from the
loop's integer arithmetic run on dumps with noise, random carrier phase,
signal level, sign of the residual and a data bit on every dump, with the
code error taken as zero. At SF 2,046 they come from simulations of the whole
channel, because there the code error (up to 0.3 chip at -35 dB chip SNR)
costs prompt power that a dump-level model leaves out, and the dump-level
figures are about twice as fast.

The repository reproduces neither kind of run, and this holds for every run
count, median and rate in this section. The dump-level model is
not part of it, and the SF 2,046 runs used copies of ``trk_pull_in_sf2046``
and ``trk_pull_in_sf2046_weak`` with other stimulus seeds, which no make
target runs. ``make test`` runs ``trk_pull_in_sf12`` once at 0 dB and holds it
to the slowest TRACK entry and the 99 % settling time of the 0 dB row. It
also runs ``trk_pull_in_sf2046`` and ``trk_pull_in_sf2046_weak`` once each, at
0 and -35 dB, and checks the Doppler word against 20 Hz from 10.8 million
cycles after PULL_IN on.

.. list-table::
   :header-rows: 1

   * - case
     - runs
     - TRACK, median
     - TRACK, slowest
     - within 20 Hz, median
     - within 20 Hz, slowest
   * - SF 12, reset settings, 10 dB chip SNR
     - 300
     - 138
     - 235
     - 123
     - 256 for 99 % of the runs
   * - SF 12, reset settings, 0 dB chip SNR
     - 1,000
     - 140
     - 270 (692,000 cycles)
     - 131
     - 261 for 99 % of the runs (670,000 cycles, 8.2 ms)
   * - SF 12, reset settings, -18 dB chip SNR
     - 1,000
     - 181
     - 294 (754,000 cycles)
     - see below
     - see below
   * - SF 2,046, earlier set for 156 Hz handoffs, 0 dB chip SNR
     - 16
     - 22
     - 30 (6.5 million cycles, 80 ms)
     - 15
     - 19 (4.1 million cycles, 51 ms)
   * - SF 2,046, earlier set for 156 Hz handoffs, -35 dB chip SNR
     - 32
     - 28
     - 55 (12.0 million cycles, 146 ms)
     - 18
     - 48 (10.5 million cycles, 128 ms)

An interval is 2,563 cycles at SF 12 and 218,453 cycles at SF 2,046 with
eight dumps of 1,023 chips. At SF 12 and 0 dB the Doppler word is within
20 Hz of the carrier 58 intervals after TRACK in 99 % of the runs, and
within 40 Hz at most 43 intervals (110,000 cycles) after it. Tests that
check the Doppler word at SF 12 against 40 Hz therefore start 250,000 cycles
after TRACK. No run lost lock in the 1,200 intervals (3 million cycles)
after PULL_IN at any SNR from -20 dB up. The
frequency error at the entry to TRACK was 6 Hz median and at most 54 Hz at
0 dB, and 15 Hz median and at most 89 Hz at -18 dB.

At -18 dB the Doppler word keeps a jitter of 23 Hz rms in TRACK (13 Hz at
-12 dB, 3.4 Hz at 0 dB), which comes from the proportional path and does not
disturb the phase lock, so a fixed bound of 20 or 40 Hz on single words does
not hold there. At -20 dB TRACK still came in every run, after 282 intervals
median and 564 at most. For comparison, an ``FLL_GAIN`` of 0x640 with the
same lock settings reached TRACK in 54 of 300 runs at -18 dB, and the PLL
alone with a balance of only 16 intervals entered TRACK in a swing (125 Hz
off, median) and lost lock in 191 of 300 runs at 0 dB.

At SF 2,046 the frequency error falls below 20 Hz before TRACK, but at
-35 dB the carrier loop and its lock test are close to their limits. The 32
runs at -35 dB (16 stimulus seeds, ±156 Hz each) entered TRACK 3 Hz off
median and 11 Hz at most, lost no lock after TRACK, and kept the Doppler word
within 15 Hz from 50 intervals after PULL_IN on. The 16 runs at 0 dB (eight
of the seeds) kept it within 4 Hz. With ``LOCK_OUT`` 1 instead of 3, four of
the 32 runs at -35 dB lost lock within ten intervals of TRACK.

Settings for weak signals
~~~~~~~~~~~~~~~~~~~~~~~~~

The reset loop registers suit SF 12, where an interval of eight dumps is
about 100 chips. The prompt power scaling keeps the error sizes the same at
every rate, but the correction per interval still grows with the interval's
length. At SF 2,046 with dumps of 1,023 chips an interval lasts 2.67 ms, and
the reset ``PLL_GAIN_P`` then turns about four times the phase error per
interval, so the carrier loop oscillates and never holds carrier lock. The
FLL also needs far more gain there, because the weak search hands over up to
half a bin (750 Hz at P = 128) from the carrier, while the reset
``FLL_GAIN`` leaves the FLL off. The reset ``LOCK_IN`` asks for a balance of
64 intervals, which at these lengths could outlast ``LIMIT_PULL_IN``.

At -35 dB chip SNR with each interval scaled by its own ``SP``, the code
loop diverged about 256 intervals into TRACK. ``POWER_AVG`` 3 averages the
scaling power over about eight intervals (21 ms at dumps of 1,023 chips),
which is short against any change of the signal level on a pass.

Software programs the values below for a channel at SF 2,046 or SF 30,690
that is acquired by the weak search. One set serves from -35 dB down to
-40 dB chip SNR, and only ``SPACING`` and ``DLL_GAIN`` differ between the
correlator spacings of 13 and 26.

.. list-table::
   :header-rows: 1

   * - register
     - value
     - fields
   * - ``CH_TRK``
     - 0x02AA_000D (spacing 13), 0x02AA_001A (spacing 26)
     - ``DUMP_LEN`` 682 (three dumps per symbol at SF 2,046), ``SPACING``
       13 or 26
   * - ``CH_LOOP0``
     - 0x306C_0020 (spacing 13), 0x306C_0040 (spacing 26)
     - ``DUMPS_LOG2`` 3, ``FLL_GAIN`` 0x6C0, ``DLL_GAIN`` 0x020 or 0x040
   * - ``CH_LOOP1``
     - 0x6844_0580
     - ``POWER_AVG`` 3, ``ERR_SHIFT`` 8, ``PLL_GAIN_I`` 0x440, ``PLL_GAIN_P``
       0x580
   * - ``CH_LOOP2``
     - 0x3366_5B6C
     - ``LOCK_OUT`` 3, ``LOCK_IN`` 3, ``CARR_LOCK_TH`` 6, ``CODE_LOCK_TH``
       6, ``AID_RATIO`` at reset
   * - ``CH_LIMITS``
     - 0x1010_4080
     - ``LIMIT_PULL_IN`` 128 (1.64 s), the other fields at reset

The dump length sets the FLL's range. ``SX`` takes the data sign from the
dot product of two dumps in a row, so the discriminator changes sign where
the carrier turns a quarter cycle between them, which is at 750 Hz for dumps
of 1,023 chips, exactly half a bin. At -40 dB the data sign is often wrong,
and the mean discriminator then falls off towards the edge like ``sin 2x``
rather than ``sin x`` (with ``x`` the turn between dumps), so it is weak
well inside 750 Hz. The 300 Hz/s Doppler rate of the stimulus also carries
a handoff near the edge across it, and the FLL then pulls towards the false
lock 1.5 kHz off. Dumps of 682 chips move the edge to 1,125 Hz, so half a
bin is a turn of 60 degrees. 682 divides both SFs (3 and 45 dumps a
symbol), so no dump is cut short by a symbol boundary. A dump of 682 chips
has two thirds of the prompt SNR and two thirds of the turn per hertz, so
the FLL's frequency noise per interval of eight dumps nearly doubles. The
interval is then 5,456 chips (1.78 ms),
and the same gains give a carrier loop about 1.5 times as wide in hertz. The
FLL term takes no shift at this length (``u = v = 0``), and an ``FLL_GAIN``
of 0x6C0 removes 8 to 16 % of a small frequency error per interval.

At a spacing of 26 the code error ``(SE - SL)/SP`` has about a tenth of the
slope it has at the reset spacing. At ``SPACING`` 13 the early and late
taps sit half a chip from prompt, the discriminator is steeper, and a
``DLL_GAIN`` of 0x140 moves the code by most of its error in one interval,
so 0x020 is used there and 0x040 at spacing 26.

The carrier test is set for -40 dB. There a dump of 1,023 chips has a prompt
SNR ρ of about 4.5 dB (2.8), and before symbol lock a dump that holds a data
transition loses more. The test's ``SN/SP`` over eight dumps then has a mean
of about ``ρ/(ρ + 1) = 0.74`` for a perfect phase, less with phase jitter
and code error, and a standard deviation of about ``sqrt(2ρ + 1)/((ρ + 1)
sqrt(8))``, 0.24. Noise alone gives a mean of 0 and a standard deviation of
``1/sqrt(8)``, 0.35. A ``CARR_LOCK_TH`` of 6 (0.375) with a balance of 16
intervals (``LOCK_IN`` 3) tells the two apart, while the reset 11 (0.69)
passes only about half the intervals of a locked carrier. At 682 chips ρ is
about 1.9 and the mean 0.65, still well clear of 0.375.

The FLL and DLL gains are limited by the noise. With dumps of 1,023 chips
and twice the ``FLL_GAIN`` (0x7C0) the interval noise of ``e_fll`` kept the
Doppler word 30 to 90 Hz off in PULL_IN at -35 dB, and with the reset ``DLL_GAIN`` at spacing 26 the
code moved by more than half a chip in single intervals. A smaller FLL gain
lags the Doppler rate instead. At 0x5C0 the FLL left a steady error of 10 to
30 Hz at -35 dB, where the PLL slips instead of pulling in.

The tests ``trk_pull_in_sf2046`` and ``trk_pull_in_sf2046_weak`` and the
SF 2,046 rows of the table in "Settling after lock" use an earlier set for
handoffs within 156 Hz: ``CH_TRK`` 0x03FF_001A, ``CH_LOOP0`` 0x306C_0140,
``CH_LOOP1`` 0x6844_0580 and ``CH_LOOP2`` 0x30B8_5B6C (``LOCK_IN`` 0, the
other fields at reset). Those rows were measured before the FLL was held on
the carrier detector's count. The set was not run from half a bin.

Pull-in from the weak search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below took the settings above on the bench of ``trk_weak_lock``,
one channel and the loop processor with a stimulus at a Doppler of 900 Hz
and 300 Hz/s. The bench hands over with the given carrier and code errors,
then asks for TRACK within ``LIMIT_PULL_IN`` and for TRACK to be held for
the hold time given. ``make test`` runs only the bench's own case (seed 7,
-40 dB, SF 2,046, spacing 13, -750 Hz and -0.5 chip, held for 8.7 million
cycles), and every other run is one simulation of that bench with plusargs,
for example
``+snr=-40 +sf=2046 +seed=17 +residual=750 +code_offset=-0.5 +trk=02AA000D
+loop0=306C0020 +loop1=68440580 +loop2=33665B6C +limits=10104080
+hold=20000000``. A handoff error of +750 Hz puts the frequency of the Doppler
word 750 Hz above the carrier's Doppler at the handoff, and the Doppler rate
then closes the error, while at -750 Hz the rate widens it.

.. list-table::
   :header-rows: 1

   * - chip SNR, SF, spacing
     - seeds
     - runs
     - TRACK reached
     - time to TRACK, fastest, median, slowest
     - TRACK held for
   * - -35 dB, 2,046, 13
     - 7, 11, 13, 17
     - 16
     - 16
     - 133, 208, 329 ms
     - 49 ms
   * - -35 dB, 2,046, 26
     - 7, 11, 13, 17
     - 16
     - 16
     - 132, 206, 356 ms
     - 49 ms
   * - -40 dB, 2,046, 13
     - 7, 11, 13, 17, 19, 23
     - 18
     - 18
     - 158, 420, 1,040 ms
     - 49 ms (seeds 7 to 13), 244 ms (seeds 17 to 23), 1.22 s (seed 7,
       -750 Hz and -0.5 chip)
   * - -40 dB, 2,046, 26
     - 7, 11, 13, 17, 19, 23
     - 18
     - 18
     - 267, 564, 1,454 ms
     - 49 ms (seeds 7 to 13), 244 ms (seeds 17 to 23)
   * - -40 dB, 30,690, 13
     - 7, 17, 19, 23
     - 8
     - 8
     - 146, 324, 555 ms
     - 49 ms (seed 7), 244 ms (seeds 17 to 23)
   * - -40 dB, 30,690, 26
     - 17, 19, 23
     - 6
     - 6
     - 156, 308, 702 ms
     - 244 ms, and 1.22 s for seed 17 at +750 Hz and +0.5 chip

At -35 dB every seed ran the four handoffs of ±750 Hz with ±0.5 chip. At
-40 dB and SF 2,046 the seeds 7, 11 and 13 ran all four, and the seeds 17,
19 and 23 ran two each: +750 Hz with -0.5 chip and -750 Hz with +0.5 chip
at spacing 13, and the two handoffs of equal signs at spacing 26. At SF
30,690 seed 7 ran the two of equal signs at spacing 13, and the other seeds
ran the same pairs as at SF 2,046. Every run reached TRACK and held it for
the whole hold time. The slowest, seed 11 at spacing 26 from -750 Hz and
+0.5 chip, took 119.1 million cycles, within the ``LIMIT_PULL_IN`` of 1.64 s
(134.2 million cycles) but beyond 64 (0.82 s). At -35 dB a ``CARR_LOCK_TH``
of 8 (``CH_LOOP2`` 0x3386_5B6C) gave the same result in 24 runs (seeds 7, 11
and 13).

At spacing 26 a ``DLL_GAIN`` of 0x140, twice 0x040, also reached TRACK in
the 14 runs tried, the eight of seeds 7 and 11 at -35 dB and the six of equal
signs of seeds 7, 11 and 13 at -40 dB. At -40 dB it took 13.8 to 91.5
million cycles where 0x040 took 32.3 to 56.7 million, so 0x040 is kept.

With dumps of 1,023 chips and otherwise the same settings (spacing 13),
-40 dB handoffs of ±750 Hz and ±0.5 chip at SF 2,046 reached TRACK in 4 of 6
runs (seeds 7, 11 and 13) and at SF 30,690 in 1 of 2 (seed 7). Every
failure stayed in PULL_IN for the whole 1.64 s.

Weak-search handoffs at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make target-weak-track`` runs channel 1 of the large build from the weak
search to TRACK and frames in memory at SF 2,046 and 30,690, -40 and -35 dB
chip SNR and spacings of 13 and 26, on stimulus seeds 61 to 68, with every
register unknown at the start, and the pull-in bench of its folder from
handoffs of ±0.5 chip and ±0.5 bin at -35 dB. ``top_weak_track_large`` in
``make test`` is its SF 2,046, -40 dB, spacing 13 run on seed 61.

The target was run whole with the settings of "Settings for weak signals",
except that at SF 30,690 no run waited for a frame (``--frame-seeds-30690
0``), because one frame comes about a billion cycles after TRACK, which is
several hours of simulation. Every top-level run read all 157 readable words
at TRACK and after its frames or hold, and none had an unknown bit. No run
lost lock. At the end of a hold the code was within 0.42 chip and the Doppler
word within 11 Hz of the stimulus in every top-level run.

.. list-table::
   :header-rows: 1

   * - run
     - TRACK reached
     - time to TRACK after PULL_IN, range and median
     - frames
     - handoff from the stimulus
   * - top level, SF 2,046, -40 dB, spacing 13
     - 8 of 8
     - 146 to 766 ms, 302 ms
     - 2 in each of 7 runs; seed 65 none in 981 ms of TRACK, with node sync
       coming and going
     - -0.23 to 0.30 chip, -0.44 to 0.34 bin
   * - top level, SF 2,046, -40 dB, spacing 26
     - 8 of 8
     - 100 to 672 ms, 262 ms
     - 2 in each of 8 runs
     - the same
   * - top level, SF 2,046, -35 dB, spacing 13
     - 8 of 8
     - 117 to 226 ms, 156 ms
     - 2 in each of 8 runs
     - -0.10 to 0.53 chip, -0.22 to 0.56 bin
   * - top level, SF 2,046, -35 dB, spacing 26
     - 8 of 8
     - 128 to 249 ms, 169 ms
     - 2 in each of 8 runs
     - the same
   * - top level, SF 30,690, -40 dB, spacing 13
     - 8 of 8, held 733 ms each
     - 100 to 290 ms, 146 ms
     - not waited for
     - -0.17 to 0.34 chip, -0.44 to 0.34 bin
   * - top level, SF 30,690, -40 dB, spacing 26
     - 8 of 8, held 733 ms each
     - 53 to 420 ms, 135 ms
     - not waited for
     - the same
   * - top level, SF 30,690, -35 dB, spacing 13
     - 8 of 8, held 733 ms each
     - 34 to 82 ms, 52 ms
     - not waited for
     - -0.17 to 0.28 chip, -0.44 to 0.34 bin
   * - top level, SF 30,690, -35 dB, spacing 26
     - 8 of 8, held 733 ms each
     - 34 to 101 ms, 67 ms
     - not waited for
     - the same
   * - pull-in, SF 2,046, -35 dB, both spacings, four handoffs each
     - 64 of 64, held within 8 Hz
     - 123 to 494 ms
     -
     - -0.537 and 0.463 chip, ±0.5 bin
   * - pull-in, SF 30,690, -35 dB, both spacings, four handoffs each
     - 64 of 64, held within 8 Hz
     - 39 to 128 ms
     -
     - -0.537 and 0.463 chip, ±0.5 bin

The target reports two runs as missed. Seed 65 at -40 dB and spacing 13
held TRACK within 0.06 chip and 11 Hz but delivered no frame, while the
decoder's node sync (``CH_STATUS.NODE_LOCK``) came and went, and the cause
was not looked into. Seed 63 at -35 dB
was handed over 0.530 chip from the received code at both spacings, beyond
the half chip that the test allows, and reached TRACK in 133 and 169 ms
(weak-search specification, "Handoff", gives the bound of the handoff).

Activation and aiding outside tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel is active while ``seq_state`` is PULL_IN or TRACK and its abort is
low. When it becomes active the loop loads ``F = ddc_doppler_fcw << 16`` from
that cycle, clears the interval sums, the dump count and the lock detectors,
forgets the previous prompt, and arms the first interval again, so that its
``SP`` sets the scaling power ``A`` afresh. Dumps are taken from the cycle after the
channel becomes active, and a dump at any other time is ignored. The first
whole dump taken and the half dumps before it are discarded (see "Per
dump"), and the discard is armed again every time the channel becomes
active, after an abort too.

Carrier aiding runs in every state except IDLE, so the code rate follows
every Doppler word change, including the frequency acquisition updates in
FREQ_ACQ. In FREQ_ACQ, CODE_SEARCH, WEAK_SEARCH and HOLDOFF the loop writes
``O = -((W*AID_RATIO) >>> 24)`` with ``W = ddc_doppler_fcw`` whenever the
Doppler word differs from the one used for the last offset written, or no
offset has been written since the last abort. In PULL_IN and TRACK the offset
is written only at interval ends, as above. In IDLE nothing is written.

Abort
~~~~~

When ``seq_abort[c]`` rises, a job of channel ``c`` in progress is cut off
with no write, a waiting dump is dropped, and the channel's context (``F``,
sums, counters, lock bits, previous prompt, scaling power, last aiding word)
is cleared.
``loop_abort_ack[c]`` follows ``seq_abort[c]`` one cycle later in both
directions. The other channel is not disturbed.

Schedule and cycle load
~~~~~~~~~~~~~~~~~~~~~~~

The loop has one 18 by 18 signed multiplier with a two-cycle latency. A dump
waits in the tracking unit's output registers, which hold it until the
channel's next dump. From there one shared scaler moves it into the holding
register of its channel, one sum a cycle in the order ``EI``, ``EQ``, ``PI``,
``PQ``, ``LI``, ``LQ``, so the move takes seven cycles with the cycle that
picks it. The scaler serves the lowest channel first when both have a dump
waiting, and moves a dump only into a free holding register. The engine runs
one job at a time from the holding registers and picks the next channel
round-robin. A job is one of these:

.. list-table::
   :header-rows: 1

   * - job
     - multiplier uses
     - cycles
   * - dump
     - 11
     - 14
   * - dump that ends an interval
     - 17
     - 26
   * - half dump
     - 4
     - 7
   * - aiding outside tracking
     - 2
     - 5

The cycle counts include the one cycle in which the engine picks the next
job. A half-dump job stops once the late powers are added and skips the
prompt steps. The holding register is freed when its job starts, and a dump that
arrives while it is taken stays in the tracking unit's outputs, which so
serve as a second entry, and moves up when the job starts. A lone dump is in
its holding register eight cycles after the cycle it arrives in, or 14 when
the other channel's dump arrived in the same cycle, and then waits at most
one job of the other channel (26 cycles). Its Doppler word and code offset are
written at most 60 cycles after the dump. The second entry is there because the
tracking unit dumps on every symbol boundary and also every ``TRK_DUMP_LEN``
chips, so a boundary one or two chips after a count dump gives two dumps
close together. The loop keeps up if no channel has three dumps within three
chips (80 cycles) and no two within 14 cycles, so that a dump is never
replaced in the tracking unit's outputs before it is moved. That holds
whenever ``TRK_DUMP_LEN`` is 0 or at least 3, because the count restarts at
each dump, a chip lasts about 27 cycles and boundaries are at least 12 chips
apart. Half dumps keep to it as well. A half dump comes at least 6 chips
after the dump before it and at least one chip before the next, because a
boundary right after its chip takes its place. A half dump, a count dump and
a boundary dump span at least half a symbol, which is 6 chips or more. A
dump that arrives while the one before it still waits in the
outputs replaces it, and the checker flags it. The worst
load in use is both channels at SF 12 with an interval of one dump. Dumps
then come every 12 chips, about 320 cycles, and need 2*26 = 52 cycles, 16% of
the engine. Until symbol lock each channel also gives a half dump per
symbol, which adds 2*7 cycles to 66, 21% of the engine. The unit test runs this case, the 80-cycle spacing with both
channels dumping in the same cycle, and pairs of dumps 27 and 14 cycles apart
on both channels at once.

Channel sequencer
-----------------

States and transitions
~~~~~~~~~~~~~~~~~~~~~~

The channel sequencer owns the channel's state (codes in the shared
parameters). A state that holds a shared job is left through an abort
handshake. While the handshake is running, ``seq_state`` already shows the
new state, but no request is raised, ``seq_dop_owner`` is NONE and the
state's limit counter does not run. The handshake raises ``seq_abort``,
holds it until ``core_abort_ack`` is high, drops it, and waits for
``core_abort_ack`` to fall. The job-holding states are FREQ_ACQ (the FFT
job), CODE_SEARCH (the search), WEAK_SEARCH (the weak search) and PULL_IN or
TRACK together (the loop context and the back end), so PULL_IN to TRACK needs
no abort.

.. list-table::
   :header-rows: 1
   :widths: 16 40 16 28

   * - from
     - condition
     - to
     - also
   * - any
     - ``reg_enable`` low
     - IDLE
     -
   * - FREQ_ACQ to TRACK
     - ``core_fault``
     - reacquisition
     - abort even into the same state, centre set as below,
       ``seq_evt_lock_loss`` from PULL_IN or TRACK
   * - IDLE
     - ``reg_enable`` high
     - FREQ_ACQ
     - centre set
   * - FREQ_ACQ
     - lock count reached
     - CODE_SEARCH, or WEAK_SEARCH for select WEAK
     - ``seq_freq_lock`` set, centre set for WEAK_SEARCH
   * - FREQ_ACQ
     - update limit reached
     - WEAK_SEARCH if fallback enabled, else HOLDOFF
     - centre set for WEAK_SEARCH, ``seq_evt_holdoff`` for HOLDOFF
   * - CODE_SEARCH
     - ``srch_done`` and ``srch_found``
     - PULL_IN
     - slew to the target
   * - CODE_SEARCH
     - ``srch_done`` without ``srch_found``
     - WEAK_SEARCH if fallback enabled, else FREQ_ACQ, or HOLDOFF at the
       search limit
     - ``seq_evt_search_fail``, ``seq_search_fail``, centre set for FREQ_ACQ
       and WEAK_SEARCH
   * - WEAK_SEARCH
     - ``weak_done`` and ``weak_found``
     - PULL_IN
     - Doppler word set, slew to the target
   * - WEAK_SEARCH
     - ``weak_done`` without ``weak_found``
     - HOLDOFF
     - ``seq_evt_search_fail``, ``seq_search_fail``, ``seq_evt_holdoff``
   * - WEAK_SEARCH
     - LIMIT_WEAK expired
     - HOLDOFF
     - ``seq_evt_holdoff``
   * - PULL_IN
     - code lock and carrier lock
     - TRACK
     - ``seq_evt_track``
   * - PULL_IN
     - LIMIT_PULL_IN expired
     - reacquisition
     - ``seq_evt_lock_loss``, centre set
   * - TRACK
     - code lock or carrier lock low, or ``trk_code_chip`` unchanged for
       2^20 cycles
     - reacquisition
     - ``seq_evt_lock_loss``, no centre set
   * - HOLDOFF
     - LIMIT_HOLDOFF expired
     - FREQ_ACQ, or WEAK_SEARCH for select WEAK
     - centre set

Rows are checked in table order, so in FREQ_ACQ an update that reaches the
lock count and the update limit at once gives lock.

The weak search is open to a channel only when the build has it
(``WEAK_EN = 1`` and ``reg_weak_en`` high) and the active SF
(``reg_sf``, the applied ``CH_SF``) is at least 2,046. The test is made in
the cycle of each transition, on every route. When it fails the sequencer
behaves exactly as a build without the weak search: the WEAK select behaves
as NSEG, the fallback after the update limit goes to HOLDOFF, the fallback
after a failed search is not taken, and reacquisition and HOLDOFF go to
FREQ_ACQ. At SF 12 one bit's 32 transforms would take about 90 bits, so
the N-segment path is the only useful one there. A commit that lowers the SF
while the channel is already in WEAK_SEARCH does not end the state, because
the search latches its settings per dwell and the state has its own limit.

Reacquisition goes to the path set by ``reg_acq_sel``. LAST returns to the
path that last reached PULL_IN (FREQ_ACQ when that was the N-segment search,
WEAK_SEARCH when it was the weak search, FREQ_ACQ after reset). NSEG goes to
FREQ_ACQ, WEAK goes to WEAK_SEARCH, and the value 3 behaves as NSEG. Both
go to FREQ_ACQ when the weak search is not open.

For example, a channel acquired by the weak search at SF 2,046 with select
LAST loses lock after software has committed SF 12. It goes to FREQ_ACQ,
not back to WEAK_SEARCH, and on frequency lock to CODE_SEARCH.

Doppler centre
~~~~~~~~~~~~~~

Every acquisition attempt starts from the channel's Doppler centre word
``reg_dop_centre`` (register ``CH_DOP_CENTRE``), except the first attempt
after a loss of lock in TRACK. That one resumes from the Doppler word held at
the loss, which is the best estimate there is, and FLL updates in noise are
rejected by the peak test, so the word cannot walk. If that attempt fails, the
next one, after HOLDOFF or a failed search, starts from the centre word. "Centre set" in the table
means that on the transition the sequencer sends ``seq_dop_set_valid`` with
``seq_dop_set_word = reg_dop_centre`` for one cycle. The pulse comes one cycle
after the transition, in the first cycle in which ``seq_state`` shows the new
state, and the word is the value ``reg_dop_centre`` had in the cycle of the
transition. So it is sent on every entry into FREQ_ACQ and into WEAK_SEARCH
except an entry from TRACK, and no entry into any other state sends it.
No set is sent while ``reg_srst`` is high.

The set always comes before the first FLL update or weak job of the new
state. Both states raise their request only once the handshake is over, and
the handshake starts in the same cycle as the set. In that cycle the owner is
NONE if a handshake runs, or FQA on entry from IDLE or HOLDOFF, when no FLL
job of the channel can be in flight. Without the centre, a long run of failed
attempts in noise lets the Doppler word walk megahertz away, and the
returning signal then falls outside the decimated band.

For example, software that knows the pass's predicted Doppler writes it to
``CH_DOP_CENTRE`` and enables the channel. The word is set to it on the way
into FREQ_ACQ, and again every time HOLDOFF expires, a search fails or a
pull-in times out. After a loss of lock in TRACK the channel first tries again
from the Doppler it was tracking.

Frequency acquisition
~~~~~~~~~~~~~~~~~~~~~

``seq_fll_req`` is high in FREQ_ACQ once the handshake is over. Each
``fqa_upd_valid`` counts one update and, with ``fqa_upd_in_bound``, one
consecutive in-bound update. An update out of bound clears the consecutive
count. Both counts are cleared on entry. Lock is reached when the
consecutive count equals ``reg_fll_lock_count`` (0 counts as 16), and the
limit when the update count equals ``reg_fll_update_limit`` (0 counts as
256). ``seq_freq_lock`` is set at frequency lock and cleared on entry to
FREQ_ACQ, in IDLE and by the channel clear.

Code search and handoff
~~~~~~~~~~~~~~~~~~~~~~~

``seq_srch_req`` is high in CODE_SEARCH once the handshake is over. Every
``srch_slew_valid`` in CODE_SEARCH is passed on one cycle later as a slew of
0 chips and ``srch_slew_frac``/256 chip.

At ``srch_done`` with ``srch_found``, the handoff moves the code NCO by whole
chips only. The passes have already slewed the NCO to the fractional phase of
the accepted hypothesis, and ``srch_target_chip`` is the chip index that the
prompt NCO holds in the ``srch_done`` cycle (the search asserts ``srch_done``
a few cycles after the chip boundary it refers to, well before the next one).
Slewing to the target fraction as well would move the NCO back by the delay
of the chip sample path, because the NCO has run on past that boundary by
then. So the sequencer takes ``d = srch_target_chip - trk_code_chip`` of that
cycle, subtracts 1,023 if ``d > 511`` and adds 1,023 if ``d < -511``, and
sends ``seq_slew_chips = d`` (-511 to +511) one cycle after ``srch_done``.
``seq_slew_frac`` carries ``srch_target_frac``, which the N-segment search
always reports as 0, so the fractional phase is left alone. If ``srch_done``
and ``srch_slew_valid`` meet, only the handoff slew is sent.

For example, with the NCO at chip 880 and 67/256 in the ``srch_done`` cycle
and a target of chip 258, ``d = -622`` becomes +401 chips. The slew is sent
one cycle later and takes effect 352 cycles after that (see Slews in the
front end), so the NCO has run on for 353 cycles, about 13.2 chips at the
nominal rate, to about chip 893.5. The slew moves it to about chip 271.5,
which is the target plus the 13.2 chips by which the received code has moved
on as well. The slew adds no fraction, so the NCO keeps the fractional phase
that its own rate gives it.

A failed search raises ``seq_evt_search_fail``, sets ``seq_search_fail`` and
counts. When the count of failed searches reaches LIMIT_SEARCHES (0 counts as
256) the channel goes to HOLDOFF and the count is cleared, otherwise it goes
back to FREQ_ACQ. The count is also cleared when a search succeeds. The
sticky ``seq_search_fail`` is cleared on entry to PULL_IN and by the channel
clear.

Weak search and handoff
~~~~~~~~~~~~~~~~~~~~~~~

In WEAK_SEARCH ``seq_half_chip`` is high from the first cycle of the state,
and the tracking channel puts the early and late grids exactly half a chip
from prompt whatever ``CH_TRK.SPACING`` holds. The grid spacing register
follows one cycle later and the chip codes five cycles after that, so
``seq_weak_req`` rises 16 cycles after the handshake is over (or after the
entry, when no handshake runs), once every early chip code is on the new
grid. It stays high until the state is left, and while it is high the
Doppler owner is WEAK, so the search's ``weak_dop_set_valid`` writes the
word. The centre set on entry comes before the request.

The search ends with a one-cycle ``weak_done``. With ``weak_found`` the
handoff works as for the N-segment search: the whole chips are taken from
``weak_target_chip`` against ``trk_code_chip`` in the ``weak_done`` cycle,
and ``weak_target_frac`` is sent as ``seq_slew_frac``, an offset from the
NCO's fractional phase. ``seq_dop_set_valid`` with
``seq_dop_set_word = weak_dop_word`` is sent with the slew, one cycle after
``weak_done``, through the same DDC port as the centre set. The channel
enters PULL_IN, ``seq_half_chip`` falls and the programmed spacing returns.
Without ``weak_found`` the channel goes to HOLDOFF with
``seq_evt_search_fail``, ``seq_search_fail`` and ``seq_evt_holdoff``.

The test ``chan_seq`` takes every route into WEAK_SEARCH at SF 2,045 and
2,046 and checks the handoff, and ``rx_weak_grid`` checks the early chip
boundaries of a whole channel against a code NCO model at half a chip in
WEAK_SEARCH, with the spacing register changed to 0, 5, 26 and 13 there, and
at the programmed spacing again after the handoff.


Limits
~~~~~~

``reg_limits`` holds four 8-bit limits. A limit of 0 counts as 256. The time
limits count from the end of the handshake, and a state times out exactly
``L * 2^T`` cycles after it began.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - reset
     - unit
     - longest
   * - ``LIMIT_PULL_IN``
     - 7:0
     - 16
     - 2^20 cycles (12.8 ms)
     - 3.3 s
   * - ``LIMIT_HOLDOFF``
     - 15:8
     - 64
     - 2^20 cycles (12.8 ms)
     - 3.3 s
   * - ``LIMIT_SEARCHES``
     - 23:16
     - 16
     - failed searches
     - 256
   * - ``LIMIT_WEAK``
     - 31:24
     - 16
     - 2^24 cycles (205 ms)
     - 52 s

The module parameters ``TICK_LOG2 = 20`` and ``WEAK_TICK_LOG2 = 24`` set
``T``. Unit tests shorten them.

Soft reset
~~~~~~~~~~

While ``reg_srst`` is high the state is IDLE and ``seq_chan_clear`` is high.
When ``reg_srst`` rises the sequencer runs the abort handshake (or finishes
the one in progress), and ``seq_srst_ack`` rises once the handshake is over.
The channel leaves the clear only when ``reg_srst`` is low and the handshake
is over. ``seq_chan_clear`` and ``seq_srst_ack`` then fall together, and the
next cycle the state follows the table from IDLE.

Status and events
~~~~~~~~~~~~~~~~~

``seq_dop_owner`` is FQA in FREQ_ACQ, WEAK while ``seq_weak_req`` is high,
LOOP in PULL_IN and TRACK, and NONE in every other state and during a
handshake. ``gb_rx_chan`` shows the channel clear as ``seq_srst``. The events ``seq_evt_track``,
``seq_evt_lock_loss``, ``seq_evt_search_fail`` and ``seq_evt_holdoff`` are
one-cycle pulses in the cycle the new state is entered.

Upset protection
~~~~~~~~~~~~~~~~

Two registers of the sequencer are checked for legal values every cycle: the
state ``u_seq.state_q`` (IDLE to HOLDOFF, codes 0 to 6) and the abort
handshake ``u_seq.hs_q`` (idle, raise and fall, codes 0 to 2). In the cycle
either holds another value, ``seq_illegal`` is high for that one cycle and
the next edge puts the state to IDLE and starts the abort handshake, because
any shared unit may still hold a job of the channel. The counts and the
frequency lock status are cleared as on leaving a job.

The route always ends with a complete handshake whose ``seq_abort`` rises
after the illegal value, because the tracking channel cancels a pending slew
only in the first cycle of an abort. A handoff slew is sent in the first
cycle of its own abort and survives it, so an abort that was already running
would leave it to move the code NCO after the recovery has begun. The handshake register therefore
goes as follows at the edge after the illegal value:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - in the cycle of the illegal value
     - handshake
   * - ``core_abort_ack`` high
     - FALL, and a second handshake is due
   * - ``core_abort_ack`` low, ``seq_abort`` high
     - RAISE is kept, and a second handshake is due
   * - ``core_abort_ack`` and ``seq_abort`` low
     - RAISE, so ``seq_abort`` rises at this edge

A due handshake starts when FALL sees ``core_abort_ack`` low. Instead of
going to idle the register goes to RAISE, so ``seq_abort`` rises in the
next cycle after at least one cycle low, and the second handshake runs as
any other. The flag that marks it due (``u_seq.rerun_q``) is set by the
first two rows, cleared by the third, cleared when the second handshake
starts and cleared by a hard reset. Another illegal value while one is due
adds no third handshake. The channel clear waits for the second handshake as
well before ``seq_srst_ack`` rises. The flag has no illegal value. An upset
of it adds a handshake or drops the second one, and the channel reaches IDLE
and reacquires either way. From IDLE the channel then
reacquires by itself through FREQ_ACQ, with the centre set, and needs no
software. The core counts the pulse in ``SEU_ILLEGAL`` (bit ``SEQ0`` or
``SEQ1``). The state can still be flipped to another legal value, and then
the state's own limit or the lock detectors bring the channel back.

``core_fault`` is a one-cycle pulse from the core when a shared unit has
dropped this channel's job after an upset of its own. In any job-holding
state, with no handshake running, the sequencer then takes the
reacquisition transition exactly as for a loss of lock, and runs the abort
handshake even when the new state is the old one (FREQ_ACQ back to
FREQ_ACQ, for example), so every unit clears the channel's context before
the new request. A fault during a handshake needs nothing, because the
abort is already on its way.

The test ``chan_seq`` writes an illegal value into each register for one
cycle from the testbench and sends a fault in each job-holding state, and
``rx_upset`` does the same for the state at the channel's ports. ``chan_seq``
also writes illegal values in every phase of a handoff's abort, with the
handoff slew pending in a model of the tracking channel, and requires one new
abort rise after each and no slew taking effect after the recovery.
