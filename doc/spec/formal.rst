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
(``gb_dma_order_chk``, ``gb_frame_sync_order_chk``, ``gb_fft_arb_order_chk``
and ``gb_meas_order_chk`` in ``dv/checkers``), which run with the tests
``dma``, ``frame_sync``, ``fsy_model``, ``fft_arb``, ``weak_arb`` and
``meas_latch``.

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
   * - ``dma``
     - ``gb_dma``
     - No W beat before its AW, WLAST on the length-th beat of each burst, at
       most four bursts outstanding, every burst inside its ring, continuing
       the previous burst of the ring and clear of the records that software
       has not returned (DR-19). The DMA takes one slot at a time, reads only
       that slot and returns it once, and every record taken ends as one
       record event or one drop on its ring
     - bounded, depth 20
   * - ``dma`` task ``drain``
     - ``gb_dma``
     - After one flipped bit of the record state, and with no new records,
       the DMA is idle again within a bound
     - not in ``make formal``: the bounded run does not finish in its budget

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
  register group upset in any cycle.

Depth of the bounded proofs
---------------------------

The ``meas`` depth of 30 cycles takes the two-slot queue through every fill
and drain order and the periodic counter through more than three periods,
but the wrap of the sequence number and the drop count is not reached. The
``dma`` depth of 20 cycles takes a frame record from its take through the
CRC pass, the ring check, its bursts and B responses to its record event,
with two bursts outstanding on the way, counts a drop and takes a second
record. A measurement record needs 24 cycles to its record event, and a ring
wrap and four outstanding bursts are not reached either, so those rest on
``gb_dma_order_chk`` in the simulator. The
``tx_fifo`` depth of 40 cycles fills both slots and refuses further words,
and starts the first frame with the read of its first word. Later words are
read about 744 cycles apart at SF 12, so the read order beyond the first word
is not reached.

The aggregate of the time-shared correlator is not proved formally. It is
compared with the direct N-segment sum bit for bit in the ``srch`` test at
every N.
