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
while its proof covers one.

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
     - ``gb_vote_reg``, ``gb_meas``, ``gb_tx_code``, ``gb_trk_code``,
       ``gb_ddc``
     - With any one copy of a voted register taking any value in any cycle,
       the output of ``gb_vote_reg`` equals that of an undisturbed copy, in
       the units every copy not upset at the last edge equals the vote, and
       the measurement queue's pointer distance never turns illegal
     - unbounded: PDR for ``gb_vote_reg``, k-induction at depth 2 for the
       units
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
   * - ``dma``
     - ``gb_dma``
     - No W beat before its AW, WLAST on the length-th beat of each burst, at
       most four bursts outstanding, every burst inside its ring and clear of
       the records that software has not returned (DR-19). Each record starts
       where the previous record of its ring ended. A measurement record is
       one run of bursts from there, and a frame record is its payload run 8
       bytes further on followed by its header run at the record start
       (DR-39). The DMA takes one slot at a time, reads only
       that slot and returns it once, and every record taken ends as one
       record event or one drop on its ring
     - bounded, depth 20
   * - ``srch`` task ``n64``
     - ``gb_srch_corr``
     - Every segment sum handed to the squarers equals the direct sum T_j over
       the newest M chip samples and code chips (j-1)M to jM-1, the segments
       of a run leave numbered 1 to N, all N of them, and every |T_j|²/4
       equals the sum of the squares of the halved parts of the sums of the
       cycle before
     - bounded, depth 32, one whole run
   * - ``dma`` task ``drain``
     - ``gb_dma``
     - After one upset of the record state, and with no new records, the
       work left is at most 69·(S+1) cycles when ``dma_illegal`` pulses, it
       falls in every drain cycle, and the DMA is idle at most two cycles
       after it is gone. Here S = 2 is the longest stall of the AXI slave, and
       the work left counts S+1 cycles for every owed W beat, every B
       response still due and a pending AW, less the stall cycles already
       spent on each
     - not in ``make formal``: PDR had not closed it in runs of up to five
       minutes

Sizes and environment
---------------------

The units have no parameters for ring sizes, frame lengths or slot counts,
so the wrappers bound the environment instead:

* ``dma``: rings of 64, 40 and 160 bytes, the first across a 4 KB boundary,
  frames of 1 to 16 bytes, no ring initialization and no parity errors.
  Software moves its read pointer to the write pointer at any time. The AXI
  slave stalls each channel at most two cycles and answers B only for bursts
  whose last beat is in. The frame sync never offers a slot that the DMA
  holds, which the ``frame_sync`` proof shows. Record data are constants.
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
  counter, the sequence number, the drop count and the queue's head and tail
  pointers (DR-38).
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
``dma`` depth of 20 cycles takes a frame record from its take through the
ring check, its payload read, its payload and header bursts and their B
responses to its record event in cycle 11, with two bursts outstanding on
the way, counts a drop and takes a second record. A measurement record
needs more than 20 cycles to its record event, and a ring
wrap and four outstanding bursts are not reached either, so those rest on
``gb_dma_order_chk`` in the simulator. The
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

The ``drain`` task states the drain bound as a safety property, so it needs
no depth. At most 64 W beats are owed (four bursts of 16), at most four B
responses are due and at most one AW is pending, so with S = 2 the work left
is at most 207 cycles, and the DMA is idle within 209 cycles of
``dma_illegal``. The property rests on the reachable state of the queue, which
PDR has to find by itself, and it did not close in the time that ``make
formal`` allows. The ``dma`` test drains the DMA after an upset in
simulation.

The chain half of the aggregate, Z_j(t) = Z_(j-1)(t-M) + |T_j(t)|²/4 through
the chain memory, is not proved formally, and nor are the segment sums at N
other than 64. The same proof had not finished after two minutes at N = 16
and three at N = 32, and at N = 2, with 128 products to a segment, it was
still in the solver after five. The ``srch`` test
compares R_N with the direct N-segment sum of the model bit for bit at every
N, and ``gb_srch_corr_chk`` checks every segment sum and |T|²/4 there.
