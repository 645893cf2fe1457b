Formal proofs
=============

Some properties are hard to reach in simulation: a slot handed back in the
same cycle as a new frame ends, an FLL request that meets a weak-search bit
start, an upset in the one cycle where it matters. We prove these at small
sizes with SymbiYosys, at the ports of each unit. Every proof has a wrapper
module under ``dv/formal`` that instantiates the unit, constrains its
environment with assumptions and states the properties as immediate
assertions, or as clocked assertions of one expression, with counters and
shadow models where an order has to be tracked. The same properties are
written as concurrent assertions in checkers bound to the units
(``gb_dma_order_chk``, ``gb_frame_sync_order_chk``, ``gb_fft_arb_order_chk``,
``gb_meas_order_chk`` and ``gb_srch_corr_chk`` in ``dv/checkers``), which run
with the tests ``dma``, ``frame_sync``, ``fsy_model``, ``fft_arb``,
``weak_arb``, ``meas_latch`` and ``srch``. The search checker covers every N,
while its proof covers one. The DMA checker holds the drain bound at the
longest stall that the slave of the test actually makes, while its proof
fixes that stall at two cycles.

``make formal`` runs every proof, two at a time, and prints one line per
proof with its result, engine, depth or induction result and run time. A
proof that fails, stays undecided, times out or cannot run fails the target.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 16 14 40 30

   * - proof
     - unit
     - properties
     - result
   * - ``vote``
     - ``gb_dma_tmr``, ``gb_meas``, ``gb_tx_code``, ``gb_trk_code``,
       ``gb_ddc``
     - With any one copy of a voted register taking any value in any cycle,
       the output of ``gb_dma_tmr`` equals that of an undisturbed copy, and
       in the other units every copy not upset at the last edge equals the
       vote
     - unbounded: PDR for ``gb_dma_tmr``, k-induction at depth 2 for the
       others
   * - ``fft_arb``
     - ``gb_fft_arb``
     - At most one job owns the engine and its banks. An FLL grant goes to
       a live request on a free engine. A weak job keeps the memory until its
       own release. After a weak bit is refused during an FLL job, no FLL job
       starts before the next weak grant, and the next weak request on an
       engine that no FLL job holds is granted (DR-1). A held FLL request is
       granted within 57 cycles
     - unbounded (PDR), both safety and bound
   * - ``frame_sync``
     - ``gb_frame_sync``
     - The frame sync never offers, and never writes, a slot that the DMA
       holds. Every frame end gives exactly one of the frame-ok, CRC-fail and
       header-fail events, a dropped frame is a frame end with a drop count,
       and every frame kept is offered, at most two per channel, in the
       order in which the frames were kept
     - unbounded, k-induction at depth 4
   * - ``meas``
     - ``gb_meas``
     - Every trigger gives exactly one record event or one drop, two cycles
       later, and the drop count follows the drops. The queue holds every
       record not yet taken, at most two. Records leave numbered 1, 2, 3 in
       order, the snapshot is the newest record, and all fields of a record
       come from one cycle
     - bounded, depth 30
   * - ``tx_fifo``
     - ``gb_regs_tx``, ``gb_tx_mod``
     - A word enters the FIFO exactly when it is taken, the FIFO holds at
       most two frames and refuses only when it holds two, and every refusal
       is counted in ``TX_CNT_REFUSED``. A word of the memory is never
       overwritten before it is read, and reads follow the write order
     - bounded, depth 40
   * - ``dma`` task ``axi``
     - ``gb_dma``
     - No W beat before its AW, WLAST on the length-th beat of each burst and
       at most four bursts outstanding
     - unbounded, k-induction at depth 1
   * - ``dma`` task ``ring_place``
     - ``gb_dma``
     - Every burst inside its ring and clear of the records that software
       has not returned (DR-19)
     - bounded, depth 20 (depth 25 in ``make formal-deep``)
   * - ``dma`` task ``ring_order``
     - ``gb_dma``
     - Each record starts where the previous record of its ring ended. A
       measurement record is one run of bursts from there, and a frame record
       is its payload run 8 bytes further on followed by its header run at
       the record start (DR-39)
     - bounded, depth 20 (depth 25 in ``make formal-deep``)
   * - ``dma`` task ``record``
     - ``gb_dma``
     - The DMA takes one slot at a time, reads only that slot and returns it
       once, and every record taken ends as one record event or one drop on
       its ring
     - bounded, depth 20 (depth 25 in ``make formal-deep``)
   * - ``dma`` task ``drain``
     - ``gb_dma``
     - With upsets of the record state, one bit at a time and in any cycle,
       the DMA is idle at the latest 209 cycles after each ``dma_illegal``
       pulse, the bound of the back-end specification at a slave stall of
       S = 2
     - unbounded, k-induction at depth 1; task ``drain_cover`` reaches an
       upset with two bursts outstanding, a drain stalled on W and B, and a
       drain that ends
   * - ``srch`` task ``n64``
     - ``gb_srch_corr``
     - Every segment sum handed to the squarers equals the direct sum T_j over
       the newest M chip samples and code chips (j-1)M to jM-1, the segments
       of a run leave numbered 1 to N, all N of them, and every |T_j|²/4
       equals the sum of the squares of the halved parts of the sums of the
       cycle before
     - bounded, depth 32, one whole run

Sizes and environment
---------------------

The units have no parameters for ring sizes, frame lengths or slot counts,
so the wrappers bound the environment instead:

* ``dma``: rings of 64, 40 and 160 bytes, the first across a 4 KB boundary,
  frames of 1 to 16 bytes, no ring initialization and no parity errors.
  Software moves its read pointer to the write pointer at any time. The AXI
  slave stalls each channel at most two cycles and answers B only for bursts
  whose last beat is in, and the frame buffer answers a read in the cycle
  after its acknowledge. The frame sync never offers a slot that the DMA
  holds, which the ``frame_sync`` proof shows. Record data are constants.
  Only the ``drain`` task upsets the record state. The ``axi`` and ``drain``
  tasks also assert helper invariants on the W queue, the owed-beat count
  and the frame buffer reads, so they name signals inside ``gb_dma`` (the
  voted outputs of the queue, not the copies).
* ``frame_sync``: two channels, 8-byte frames, header check off. The frame
  buffer is replaced by a model whose reads return free values. The proof
  also asserts helper invariants on the slot and offer registers of the
  unit, so it names internal registers.
* ``fft_arb``: two channels and the weak search. A job is released by its
  owner within 6 cycles of its grant, weak bit starts come at least 4 cycles
  apart, a refused weak search asks again within 13 cycles, and a weak
  request never follows the weak search's own release in the next cycle. In the unit this holds because a bit lasts about 54,600
  cycles at SF 2,046 and its transforms end about 36,200 cycles into the next
  bit. The arbiter's 2^20-cycle time-out is outside the proof. The FLL bound
  of 57 cycles is tight at these sizes (56 fails) and grows to 65 with jobs
  of 8 cycles.
* ``meas``: both channels, every field input driven from one free value per
  cycle, periods up to 8 cycles, and while periodic records run the other
  two sources are off.
* ``tx_fifo``: 8-byte frames at SF 12, the code generator replaced by free
  chip and epoch strobes, and one reset at the start. The FIFO memory is
  replaced by a model that follows one free address.
* ``vote``: every input free, and at most one of the three copies of each
  register group upset in any cycle. In ``gb_meas`` the groups are the sample
  counter, the sequence number, the drop count, the queue head and the last
  slot (DR-38).
* ``srch``: N = 64, so M = 4, which is the smallest segment the unit allows
  and the mode with three segments per cycle and 12 taps. The window of chip
  samples, the code register and every datapath register without a reset
  start free. One run starts in the first cycle after reset, and no chip,
  code bit or clear arrives while its taps run, as in the search unit. The
  correlator has no parameter for L or N, so the proof runs the unit at its
  full 256 chips and fixes ``srch_nlog2`` instead.

Depth of the bounded proofs
---------------------------

The ``meas`` depth of 30 cycles takes the two-slot queue through every fill
and drain order and the periodic counter through more than three periods,
but the wrap of the sequence number and the drop count is not reached. The
``dma`` tasks ``ring_place``, ``ring_order`` and ``record`` run to 20 cycles,
which take a frame record from its take through the ring check, its payload
read, its payload and header bursts and their B responses to its record
event in cycle 11, with two bursts outstanding on the way, count a drop and
take a second record. A measurement record needs more than 20 cycles to its
record event, and a ring wrap and four outstanding bursts are not reached
either, so for these properties those cases rest on ``gb_dma_order_chk`` in
the simulator. ``make formal-deep`` runs the same properties to 25 cycles
outside CI (tasks ``ring_deep`` and ``record_deep``). The two ring tasks were
one task until its run time came close to the time limit of ``make formal``,
and splitting it by property keeps each well under half of that limit.
The
``tx_fifo`` depth of 40 cycles fills both slots and refuses further words,
and starts the first frame with the read of its first word. Later words are
read about 744 cycles apart at SF 12, so the read order beyond the first word
is not reached.

The ``srch`` depth of 32 cycles holds one whole run at N = 64. The run is
requested in cycle 1, its 22 tap cycles are cycles 4 to 25 and its last three
|T|²/4 values leave in cycle 28, so the last cycles check that all 64
segments came out. A later run starts from the same reset values of its
control registers, with an empty pipeline and with window, code and the
other datapath registers in some state the free start already covers, so
this run stands for every run at N = 64.

Induction proofs of the DMA
---------------------------

The AXI rules and the drain bound hold in every reachable state, so we
prove them by k-induction rather than to a depth. Each needs a few helper
invariants that make the property inductive. For the W channel these say
that the W queue holds between zero and four burst lengths of 1 to 16
beats, that its fill matches its pointers, that the owed-beat count equals
the sum of those lengths less the beats already sent plus the length of a
burst waiting on AW, and that the bursts outstanding are the queued ones
plus those whose B response is still due, at most four with the pending AW.
The port model of the wrapper then follows the queue entry by entry. Both
inductions hold in the environment of the ``dma`` wrapper above, so ring
initialization, parity errors and, in the ``axi`` task, upsets are left out.

The drain proof adds a measure of the work left, in cycles at the slowest
slave: S + 1 cycles for every owed W beat, every B response still due and a
pending AW, less the stall cycles already spent on the one in front of each
channel. At S = 2 the helpers bound it by 207 when ``dma_illegal`` pulses,
because at most 64 beats are owed, four responses are due and one AW is
pending. The measure falls by at least one in every drain cycle: a stall
spends one of the S + 1 cycles, and a transfer ends one item and clears the
stall count. In the drain the DMA sends fill beats whenever a beat is owed
and its burst is on AW, and its one frame buffer read in flight and the held
slot end within two cycles. The helpers assert these facts, and that the
time since ``dma_illegal`` plus the work left stays within 207. Once the
work is gone the drain ends and the DMA is idle in the next cycle. The last
cycle of the 209 is needed when a further upset lands in that final drain
cycle, because the DMA then stays busy for one more cycle before the new
``dma_illegal`` pulse starts the count again. With the bound set to 208 the
induction step fails on that case, which we did not show to be reachable
from reset. ``drain_cover`` shows that the upsets reach states with owed
beats and bursts outstanding, so the induction does not pass merely because
the drain is never entered.

The chain half of the aggregate, Z_j(t) = Z_(j-1)(t-M) + |T_j(t)|²/4 through
the chain memory, is not proved formally, and nor are the segment sums at N
other than 64. The same proof had not finished after two minutes at N = 16
and three at N = 32, and at N = 2, with 128 products to a segment, it was
still in the solver after five. The ``srch`` test
compares R_N with the direct N-segment sum of the model bit for bit at every
N, and ``gb_srch_corr_chk`` checks every segment sum and |T|²/4 there.
