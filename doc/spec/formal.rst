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
``gb_meas_order_chk``, ``gb_srch_corr_chk`` and ``gb_tc_dec_chk`` in
``dv/checkers``), which run with the tests ``dma``, ``frame_sync``,
``fsy_model``, ``fft_arb``, ``weak_arb``, ``meas_latch``, ``srch`` and
``tc_smoke``. The search has a second checker,
``gb_srch_chain_chk``, which compares R_N with the chain recursion in the
``srch`` test. The chain's properties of single memory words are stated in
its proof only. The carrier's checker ``gb_tx_carrier_chk`` states at full
size the relation, N·q + s = σ·M·D_div + K with s < N, the residue and
error sum bounds, the phase step while N = 0, that a commit job runs only
while a commit is pending, and the latency bounds of the ``tx_carrier``
proofs, the commit bound also for a commit written in its own load cycle.
The partial results of the divide engine are stated in the proof only. The
DMA checker holds the drain bound at the longest stall that the slave of
the test actually makes, while its proof fixes that stall at two cycles.

``make formal`` runs every proof, longest first and half as many at a time
as the machine has cores (at least two), and prints one line per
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
       engine that no FLL job holds is granted (DR-1). An FLL request that
       is live through a weak release and in the cycle after it is granted
       two cycles after the release. A held FLL request is granted within 57
       cycles, whatever the weak search asks (DR-44)
     - unbounded (PDR), both safety and bound
   * - ``frame_sync``
     - ``gb_frame_sync``
     - The frame sync never offers, and never writes, a slot that the DMA
       holds. Every frame end gives exactly one of the frame-ok, CRC-fail and
       header-fail events, a dropped frame is a frame end with a drop count,
       and every frame kept and every telecommand piece is offered, at most
       two per channel, in the order in which they were kept, also when the
       DMA hands a piece back. A channel in telecommand mode offers only
       pieces and a channel in AOS mode only frames, and the decoder's writes
       never reach a slot that the DMA holds
     - unbounded, k-induction at depth 8
   * - ``tc_dec``
     - ``gb_tc_dec``
     - Every accepted codeblock is in an offered piece, in the open piece, or
       is the codeblock of an abandon, so it reaches an offer at most once and
       exactly once unless ``CNT_TC_ABANDON`` counts it. A codeblock joins its
       piece only in the cycle its first word is written, after its middle and
       last words, at the word where the piece goes on. Each slot taken is
       offered once, pieces of a CLTU are offered in order and full unless
       last, and the decoder writes and offers only the slot it holds or the
       free next one, never a slot the DMA holds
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
   * - ``srch`` tasks ``n1`` to ``n32``
     - ``gb_srch_corr``
     - In every tap cycle of a run the code register holds the run's code
       turned by 16 chips a cycle, the adder tree holds the direct sum of
       the cycle's 16 products and the accumulator the direct sum of the
       segment so far. Every segment sum handed to the squarers equals the
       direct sum T_j over the newest M chip samples and code chips (j-1)M
       to jM-1, the segments leave numbered 1 to N in the 16 tap cycles, and
       the row read comes with the sums of the first tap cycle
     - unbounded, k-induction at depth 3
   * - ``srch`` task ``n64``
     - ``gb_srch_corr``
     - Every segment sum handed to the squarers equals the direct sum T_j over
       the newest M chip samples and code chips (j-1)M to jM-1, the segments
       of a run leave numbered 1 to N, all N of them, the row read comes with
       the sums of the first tap cycle, and every \|T_j\|²/4 equals the sum of
       the squares of the halved parts of the sums of the cycle before
     - bounded, depth 32, one whole run
   * - ``srch`` task ``square``
     - ``gb_srch_corr``
     - At any N, for even segment sums of magnitude at most 3,840 in all three
       slots, every \|T\|²/4 equals (Re T/2)² + (Im T/2)² exactly and leaves
       one cycle after the sums with their segment number and count
     - bounded, depth 2
   * - ``tx_carrier`` task ``engine``
     - ``gb_tx_carrier``, ``gb_tx_muldiv``
     - The job counter and kind are legal, a commit job runs only while a
       commit is pending and ``car_apply`` comes only in its load cycle.
       After the first load, N·q + s = σ·M·D_div + K exactly with s < N. At
       every count of a job the divide engine holds the right partial split
       of M and K and the right partial quotient and remainder of both
       numerators, so a job loads the floored quotients of σ·M·D_new + K and
       σ·M·S_take. The residue is below N outside a drain, falls in every
       drain cycle and never exceeds 2^RATIO_W - 2, and \|S\| stays below
       2·(LOAD + 1)·(2^WORD_W - 1)
     - unbounded, k-induction at depth 1
   * - ``tx_carrier`` task ``bounds``
     - ``gb_tx_carrier``
     - A changed D_src is in D_div within 2·(LOAD + 1) cycles unless it
       changes again, and a pending commit gives ``car_apply`` within
       2·LOAD cycles, outside the soft reset
     - unbounded (PDR)
   * - ``tx_carrier`` task ``relation``
     - ``gb_tx_carrier``, ``gb_tx_muldiv``
     - In every cycle from the first load, N·P + r + σ·M·S grows by exactly
       N·C + K + σ·M·D_src modulo N·2^PHASE_W, and P steps by C + q + Q + c
     - undecided, not in ``make formal`` (see below)
   * - ``tx_carrier`` tasks ``parts_m5n7`` to ``parts_m0n3_neg``
     - ``gb_tx_carrier``, ``gb_tx_muldiv``
     - At a constant ratio, the ``engine`` invariants, P stepping by
       C + q + Q + c, and in every cycle with N ≠ 0 the steps of the
       relation: r steps by s + R - c·N, S by D_src - D_div - S_take, σ·M·S
       by σ·M·D_src - σ·M·D_div - σ·M·S_take, and at a load
       N·Q + R = σ·M·S_take
     - unbounded, k-induction at depth 1
   * - ``tx_carrier`` tasks ``relation_m5n7`` to ``relation_m0n3_neg``
     - ``gb_tx_carrier``, ``gb_tx_muldiv``
     - The ``relation`` task at a constant ratio
     - bounded, not in ``make formal`` (see below)
   * - ``srch_chain`` tasks ``n1`` to ``n64``
     - ``gb_srch_chain``
     - The update of row r for chip t writes Z_j(t) = Z_(j-1)(t-M) + q_j(t)
       into entry j of the row, at the word and lane that the memory map of
       the search specification gives, and leaves every other entry as it
       was. R_N(t) = Z_(N-1)(t-M) + q_N(t) leaves exactly once, one cycle
       after the group that holds segment N. The memory is written only
       during a row update and is not accessed while an abort blocks it
     - unbounded, k-induction at depth 20, or 26 at N = 64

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
  buffer is replaced by a model whose reads return free values. Each
  channel's link mode is a free value fixed from the reset, and a channel in
  telecommand mode gets no decoded bits. A model of the decoder stands in
  for ``gb_tc_dec``: it holds at most one open slot, takes the next slot
  only while it is free, and offers its open slot at any time, also in the
  cycle of a take. It writes words into its open slot, or into the next slot
  while no unit holds it, as the decoder does before it takes a slot. The
  DMA model may hand a piece back in the cycle after it took it. The proof
  also asserts helper invariants on the slot and offer registers of the
  unit, so it names internal registers.
* ``tc_dec``: two channels at full size, every input free. The slots are
  kept as frame sync keeps them and given back by the DMA in the order
  offered, and the frame buffer port is busy in any cycle. No upset is
  injected, so the proof also asserts that the upset check never fires. It
  names the job's state, step and flags and the contexts' piece index in
  its helper invariants.
* ``fft_arb``: two channels and the weak search. A job is released by its
  owner within 6 cycles of its grant, weak bit starts come at least 4 cycles
  apart and a refused weak search asks again within 13 cycles. The weak
  search may ask in the cycle after its own release. The arbiter's
  2^20-cycle time-out is outside the proof. The FLL bound of 57 cycles is
  tight at these sizes (56 fails) and grows to 65 with jobs of 8 cycles (64
  fails).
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
* ``srch``: one task for each N. The window of chip samples, the code
  register and every datapath register without a reset start free. In tasks
  ``n1`` to ``n32`` runs start at any time on an empty pipeline, and no chip,
  code bit or clear arrives while a run is in flight, as in the search unit.
  Task ``n64`` has one run, in the first cycle after reset, with no chip,
  code bit or clear while its taps run. Task ``square`` starts from free
  segment sums in range and has no clear. The correlator has no parameter
  for L, so every task runs the unit at its full 256 chips and fixes
  ``srch_nlog2``, except ``square``, which leaves it free.
* ``tx_carrier``: a 10-bit phase (the sine table needs ten bits), 4-bit
  Doppler words, 3-bit M, N and K, a 10-bit error sum and a 4-bit refresh
  counter, so a job takes 15 cycles (LOAD = 14) and the bounds are 30 and
  28 cycles, against 108 and 106 at full size. Two channels. The Doppler
  words, track and lock flags, the soft reset, the chip level and the
  amplitude are free in every cycle. The wrapper models the register
  block: the shadow words, C included, take free values in any cycle while
  no commit is pending, the active words take the shadow words at the end
  of a ``car_apply`` cycle, and a ``COMMIT`` write can come in any cycle,
  the load cycle included. N, M, σ, K and C are therefore free among all
  values, 0 included, and change only at a commit. The hard reset comes
  once, at the start, and all register words start free. There are no
  upsets. The ``engine`` and ``relation`` tasks name the registers of the
  unit and of its engine. The ``parts_*`` and ``relation_*`` tasks tie M,
  N, K and σ of both the shadow and the active words to constants for the
  whole run (wrapper parameter ``FIXED``), so a commit still runs and can
  change C, ``EN`` and the channel but never the ratio. Each constant set
  has a ``parts`` and a ``relation`` task:

  .. list-table::
     :header-rows: 1

     * - task suffix
       - M
       - N
       - σ
       - K
     * - ``m5n7``
       - 5
       - 7
       - +1
       - 6
     * - ``m5n7_neg``
       - 5
       - 7
       - -1
       - 0
     * - ``m7n5``
       - 7
       - 5
       - +1
       - 0
     * - ``m7n5_neg``
       - 7
       - 5
       - -1
       - 4
     * - ``m3n1``
       - 3
       - 1
       - +1
       - 0
     * - ``m3n1_neg``
       - 3
       - 1
       - -1
       - 0
     * - ``m0n3``
       - 0
       - 3
       - +1
       - 2
     * - ``m0n3_neg``
       - 0
       - 3
       - -1
       - 0
* ``srch_chain``: one task for each N, with free \|T\|²/4 values. The wrapper
  drives the chain as the correlator does: row reads at least 26 cycles
  apart, as chips are, each followed by the groups of segments 1 to N in the
  cycles the correlator gives them (one segment every M/16 cycles up to
  N = 16, two per cycle at N = 32 and three per cycle for 22 cycles at
  N = 64). A pass starts only between row updates. A clear or a reset can
  come in any cycle, and after it no row is read before a pass starts. An
  abort blocks the RAM only together with a clear. The chain RAM is replaced
  by a model that keeps two neighbouring words at a free but fixed address
  and returns free values for every other read, so the proof covers every
  pair of words with any contents. The helper invariants on the row
  position and the write path name registers of the unit.

Depth of the proofs
-------------------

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

The ``srch`` tasks ``n1`` to ``n32`` close by induction because the wrapper
checks the run in every tap cycle rather than at its end. It takes the
window and the code as the run starts and builds the direct sum itself, 16
products at a time, indexed by chip as in the search specification. The
tap multiplexers, the code rotation, the adder tree and the accumulator are
compared with it in every cycle, so the solver never adds the 128 or 256
products of a long segment at once. This split is what a bounded proof of
the whole run lacked, and at N = 2 that proof was still in the solver after
five minutes.

The ``srch`` depth of 32 cycles holds one whole run at N = 64. The run is
requested in cycle 1, its 22 tap cycles are cycles 4 to 25 and its last three
\|T\|²/4 values leave in cycle 28, so the last cycles check that all 64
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

The ``square`` task needs depth 2 only. The squarers and the adder of
\|T\|²/4 sit one register stage after the segment sums, which start free, so
the second cycle already checks every pair of sums in range.

The ``srch_chain`` depth of 20 cycles, or 26 at N = 64, is longer than a row
update from its row read to the cycle that checks the memory, which is 18
cycles, or 24 at N = 64. So every check in the induction step sees its row
update from the row read on, and the only invariants needed are the row
position and an empty write path between rows.

Carrier proofs
--------------

The ``engine`` task closes at depth 1 because its invariants describe a
job at every value of the counter, one group of assertions for each count.
During the split the restoring division of M and K by the job's N has
taken i = count - 1 bits, so the low i bits of the quotient register times
N plus the remainder give the top i bits of the dividend and the other
bits still hold the rest of it. During the digits the operand has been
rotated by d bits, so its low d bits are the d bits used so far, and
quotient·N + remainder is σ·M times their two's complement value. The
engine keeps its quotients modulo 2^PHASE_W, so the wrapper follows each
quotient without the wrap, by adding the change that every digit step
makes to twice the quotient (a few units at most). These exact quotients
let the invariants be equalities of integers, without a modulus. The
operands of a job are read from the register model, the shadow words for
the word division of a commit job and the active words otherwise, which
holds because the shadow words cannot change while a commit is pending
and the active words change only in a commit's load cycle.

The error sum is bounded by what it has collected. A free engine holds at
most one job's worth, (LOAD + 1)·(2^WORD_W - 1), and while a job runs the
sum differs from the sum it took by at most one word difference per count.
At the load the taken sum leaves, so one job's worth is left. This also
shows that the sum never wraps, which the relation needs.

The commit bound is tight at these sizes, and PDR finds a counterexample
at 2·LOAD - 1 cycles. The word bound also holds at 2·LOAD + 1 cycles (107 at
full size), one cycle inside the bound of the carrier specification, and
fails at 2·LOAD.

With the ``engine`` results, the relation follows by hand. In a cycle with
no load the phase steps by C + q + c and the residue by s - c·N, while S
grows by D_src - D_div, so N·P + r + σ·M·S grows by N·C + (N·q + s) +
σ·M·(D_src - D_div) = N·C + K + σ·M·D_src modulo N·2^PHASE_W. In a load
cycle the repayment adds N·Q + R = σ·M·S_take and S loses S_take, so the
growth is the same. The ``relation`` task states this growth directly,
with the phase step taken before its wrap, together with the ``engine``
invariants. With the
ratio words free it did not finish within 420 s, in the induction step, at
4-bit or 6-bit words and with the solvers of the other proofs, and a
bounded run of the same property at 4-bit words stayed for five minutes in
cycle 18, a few cycles after the first load.

A constant ratio makes every product by a ratio word a constant multiply,
but the whole relation still does not close by induction. The induction
step was still running after nine minutes at ``m5n7`` with bitwuzla, and
after five minutes at ``m3n1_neg`` with yices. The single
steps of the growth are easy, while their sum is not. With the ``engine``
invariants and the steps below taken as assumptions, the induction step of
the sum alone took 434 s at ``m5n7``, and the same sum over free 20-bit
terms, without the unit, did not finish in four minutes. So the
``parts_*`` tasks prove the steps, with the ``engine`` invariants asserted
in the same induction, and we add them up by hand.

Take a cycle in which the unit runs with N ≠ 0, after the first load. Let
Q and R be the repayment quotient and remainder and S_take the sum the job
takes, all three 0 outside a load cycle, and c the carry into the phase.
The ``parts_*`` tasks show that

* P steps by C + q + Q + c, modulo 2^PHASE_W,
* r steps by s + R - c·N,
* S steps by D_src - D_div - S_take, without a wrap,
* σ·M·S steps by σ·M·D_src - σ·M·D_div - σ·M·S_take,
* N·Q + R = σ·M·S_take in a load cycle,
* N·q + s = σ·M·D_div + K (the ``engine`` invariant).

Adding up, N·P + r + σ·M·S steps by N·C + (N·q + s) + (N·Q + R) +
σ·M·D_src - σ·M·D_div - σ·M·S_take = N·C + K + σ·M·D_src modulo
N·2^PHASE_W. By induction over the cycles the relation then holds from the
first load for as long as the ratio stays constant, for each of the eight
constant sets. ``make formal`` runs four of the sets (``parts_m7n5_neg``,
``parts_m5n7``, ``parts_m3n1`` and ``parts_m0n3_neg``, which take both
signs, N = 1 and M = 0), and ``make formal-deep`` runs the other four with
the bounded ``relation_*`` tasks, to keep CI near half an hour. A commit that changes the ratio, a free ratio and the full
widths are not covered by these tasks. There the relation rests on the
argument above, on the ``engine`` task and on the ``a_relation`` assertion
of ``gb_tx_carrier_chk`` in the tests.

The ``relation_*`` tasks run the whole relation as a bounded proof, with
the ``engine`` invariants, at depth 20. The first load comes in cycle 15,
so these tasks check only the first few cycles of the relation, and they
are kept out of ``make formal``. ``make formal-deep`` runs the three below.
At depth 20, ``relation_m0n3`` passed in
117 s, ``relation_m3n1_neg`` in 123 s and ``relation_m5n7`` in 307 s, and
each cycle deeper takes minutes. The other five tasks have not been run. In runs to depth 40
that we stopped after eleven minutes, ``relation_m5n7`` had passed 23
cycles and ``relation_m3n1_neg`` 28.

Aggregate of the search
-----------------------

The search proofs together give the aggregate at every N, at the unit's full
L of 256 chips. Take chip t of a pass, from chip 1 on. It updates row
r = (t-1) mod M, and since the rows advance by one for every chip and wrap
at M, the previous update of row r was for chip t-M. The ``srch_chain``
proof shows that the update of chip t writes Z_j(t) = Z_(j-1)(t-M) + q_j(t)
into entry j of row r, with Z_0 = 0, leaves every other entry alone, and
gives R_N(t) = Z_(N-1)(t-M) + q_N(t). The RAM returns what was last written
to a word, as the model in the proof does. By induction over j, entry j of
row r then holds

  Z_j(t) = sum over i = 1 to j of q_i(t-(j-i)·M)

once chip t-(j-1)·M belongs to the pass, so R_N(t) is the direct N-segment
sum for every hypothesis (t of 256 or more). The chain adds in 21 bits, but
no Z_j with j < N exceeds 1,843,200 and R_N stays below 2^23 (see the widths
in the search specification), so nothing wraps.

Tasks ``n1`` to ``n32`` and ``n64`` of ``srch`` prove the segment sums and
task ``square`` the quarter squares, so q_j(t) = \|T_j(t)\|²/4 with T_j(t)
the direct sum over the window and the code at chip t. The same tasks show
the schedule that the chain wrapper drives, which is the segment numbers
and counts of every tap cycle, the row read with the sums of the first tap
cycle and \|T\|²/4 one cycle after the sums. Row reads 26 or more cycles apart
come from the chip spacing of the search unit and are not proved here. So
R_N equals the direct N-segment sum bit for bit at every N. The one limit is
N = 64, where the segment sums are proved for one run after reset by a
bounded proof rather than by induction. The ``srch`` test also compares R_N
with the direct sum of the model at every N.
