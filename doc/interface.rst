Goatsbeard-TTC interface
========================

Goatsbeard-TTC is a spread-spectrum TT&C transponder baseband. It comes in two
builds that share one core (``gb_ttc_core``). The large build
(``gb_ttc_large``) has two receive channels and the weak-signal search. The
small build (``gb_ttc_small``) has one channel and only the N-segment search.
Everything runs on one clock, the 81.92 MHz ADC sample clock. Software controls
the block over APB4, and the block writes frames and measurement records to
memory over an AXI4 write master.

Ports
-----

Both tops have the ports below. ``adc1_data`` exists in the large build only.

=============== ===== ===== ======================================================
Port            Dir   Width Description
=============== ===== ===== ======================================================
``clk``         in    1     81.92 MHz sample clock
``rst_n``       in    1     Asynchronous reset, active low
``adc0_data``   in    10    Channel 0 ADC samples, two's complement, one per clock
``adc1_data``   in    10    Channel 1 ADC samples (large build only)
``dac_i``       out   12    Return-link I samples, one per clock, on the carrier
``dac_q``       out   12    Return-link Q samples, one per clock, on the carrier
``meas_trig``   in    1     External measurement pulse, asynchronous
``irq``         out   1     Interrupt, a level
``psel``        in    1     APB4 select
``penable``     in    1     APB4 enable
``pwrite``      in    1     APB4 write
``paddr``       in    12    APB4 byte address
``pwdata``      in    32    APB4 write data
``pstrb``       in    4     APB4 byte strobes
``pprot``       in    3     APB4 protection, ignored
``prdata``      out   32    APB4 read data
``pready``      out   1     APB4 ready
``pslverr``     out   1     APB4 error
``awid``        out   4     AXI4 write address ID
``awaddr``      out   32    AXI4 write address
``awlen``       out   8     AXI4 burst length, at most 16 beats
``awsize``      out   3     AXI4 beat size, 4 bytes
``awburst``     out   2     AXI4 burst type, INCR
``awlock``      out   1     AXI4 lock, 0
``awcache``     out   4     AXI4 cache attributes
``awprot``      out   3     AXI4 protection
``awvalid``     out   1     AXI4 write address valid
``awready``     in    1     AXI4 write address ready
``wdata``       out   32    AXI4 write data
``wstrb``       out   4     AXI4 write strobes
``wlast``       out   1     AXI4 last beat
``wvalid``      out   1     AXI4 write data valid
``wready``      in    1     AXI4 write data ready
``bid``         in    4     AXI4 response ID
``bresp``       in    2     AXI4 write response
``bvalid``      in    1     AXI4 response valid
``bready``      out   1     AXI4 response ready
=============== ===== ===== ======================================================

Bursts never cross a 4 KB boundary. The AXI master has no read channels.

Clock and reset
---------------

``rst_n`` is asserted asynchronously in every flop and released through a
two-flop reset synchronizer, so the design leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. ``meas_trig`` enters through a two-flop
synchronizer as well.

A hard reset returns every register to its reset value, clears the event
counters, the interrupt status and every channel and shared unit, and drops
any frame or record in flight. While the internal reset is asserted, and in the
first clock cycle after it is released, ``pready`` is low. An APB transfer whose
access phase falls in that cycle therefore takes one wait state and then
completes normally. The AXI master drives no valid signal during reset.

A channel soft reset is requested by setting ``CH_CTRL.SRST`` and is held for
as long as software keeps the bit set. It clears that channel's datapath and
sequencer, aborts its jobs in the shared units and releases its claims on them.
The registers, the counters, the other channel and the shared units keep
running. The channel leaves soft reset only after every shared unit has
acknowledged its abort. ``CH_STATUS.SRST_ACK`` shows that all acknowledgements
are in, and the channel's ``SRST_DONE`` interrupt is raised when it rises.
If software clears ``SRST`` before the last acknowledgement, the channel still
stays in reset until it arrives. ``SRST_ACK`` is then 1 for one cycle only, and
``SRST_DONE`` is raised as usual.

Resets
------

The block has one hard reset and two soft resets, and a few controls stop
part of the work without resetting anything. The return link's soft reset
(``TX_CTRL.SRST``) is a level like the channel's. It does to the modulator
what a hard reset does and leaves the register block and every other unit
alone, as the return-link specification describes. Every soft reset clears
only the logic behind it, and the register block is never in a soft reset,
so the APB port keeps taking transfers. A port whose logic is in reset takes
no transfer: the TX FIFO refuses words, and the AXI master drives no valid
during a hard reset.

In the table, a transfer "right after" a write is one whose setup cycle is
the first cycle after that write's access cycle, with no idle cycle between
them. For the hard reset it is a transfer whose setup cycle starts at the
first rising edge of ``clk`` after ``rst_n`` rises, so that its access cycle
is the first cycle out of reset.

.. list-table::
   :header-rows: 1
   :widths: 12 20 16 18 18 16

   * - Reset
     - Clears
     - Keeps running
     - Refused while in reset
     - First transfer after the end
     - Tests
   * - ``rst_n``
     - Every register, counter and interrupt bit, every channel and shared
       unit, the TX FIFO and the measurement queue. Frames and records in
       flight are lost.
     - Nothing. The AXI interconnect must be reset with the block.
     - ``pready`` is low during the internal reset and in the first cycle
       after it. No AXI valid. The TX FIFO takes no word in that first cycle,
       and no measurement record is taken before cycle 1.
     - Takes one wait state and then completes with the reset values. A
       ``TX_FIFO_DATA`` write there is taken, since its access completes in
       the second cycle.
     - Alone: ``top_apb_small``. In mid-traffic: ``top_hard_reset_large``
       (AXI burst in flight), ``top_meas_trig_large`` (records queued),
       ``top_srst_first_small`` (return-link frame on air, channel in TRACK),
       ``top_coh_small`` (carrier following).
       First transfer: the same four tests (``ID``, ``MEAS_SEQ`` and a
       ``TX_FIFO_DATA`` write) and ``top_coh_small`` (``TX_CARR_PHASE``). ``top_random_init_small`` starts from a
       random state.
   * - ``CH_CTRL.SRST``
     - The channel's datapath and sequencer (state IDLE), and its jobs and
       contexts in every shared unit. A frame in progress is dropped and
       counted in ``CNT_DROP_LOCK``.
     - Registers, counters and interrupts, the other channel and the shared
       units. The DMA writes the channel's complete frames, a record already
       in flight included. Records show the channel with bit 30 set.
     - The channel sends no request to a shared unit, and its symbols and
       bits are ignored. Its registers stay open to APB.
     - No wait state. A write takes effect. A ``CH_STATUS`` read returns IDLE
       with ``SRST_ACK`` still 1, because the clear and the acknowledgement
       fall at the end of that cycle. The next read shows ``SRST_ACK`` at 0.
     - Alone: ``top_seq_srst_large`` (in five sequencer states). In
       mid-traffic: ``top_soft_reset_large`` (other channel delivering),
       ``top_srst_first_small`` (in a burst of the channel's ring, and a
       reset released by the next transfer), ``top_meas_trig_large``
       (records every 1,000 samples), ``trk_srst``
       (tracking channel in mid-dump, unit). First transfer:
       ``top_seq_srst_large`` (``CH_THETA`` write), ``top_srst_first_small``
       (``CH_STATUS`` read).
   * - ``TX_CTRL.SRST``
     - The TX FIFO with a partial frame, the frame on air (without a frame
       event), the encoder, the code phase and epoch, the correction, the
       held rate and the slave pipeline, and the carrier's phase, residue,
       quotient, remainder, divided and held words, error sum and any job in
       flight. ``dac_i`` and ``dac_q`` are 0.
     - Registers, ``TX_CNT_*`` counters and every other unit. Every cycle in
       reset is a frame boundary, so a pending ``TX_SF`` or ``TX_FRAME``
       commit is copied. A pending carrier commit stays pending and is the
       carrier's first job after the release.
     - A ``TX_FIFO_DATA`` write completes with ``pslverr``, also one right
       after the write that sets ``SRST``, and ``TX_CNT_REFUSED`` counts it.
       ``TX_STATUS`` shows ``IN_RESET``.
     - No wait state. A ``TX_FIFO_DATA`` write is taken, and a ``TX_STATUS``
       read returns ``IN_RESET`` at 0. With ``ENABLE`` set the first frame
       starts at the next code epoch, 1,023 chips after the release.
     - Alone: ``top_srst_first_small`` (transmitter stopped). In
       mid-traffic: ``top_srst_first_small`` (data frame on air, the next
       one half written), ``top_tx_loss_small`` (slaved), ``top_coh_small``
       (carrier following), ``tx_frames_sf12`` and ``tx_carrier`` (units).
       First transfer: ``top_srst_first_small``, ``top_coh_small``
       (``TX_CARR_PHASE``).

The controls below reset nothing. No logic is held, so no transfer is
refused and the first transfer after them sees nothing special.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Control
     - Effect
     - Tests
   * - ``CH_CTRL.ENABLE`` cleared
     - The sequencer goes to IDLE from any state and aborts the job it
       holds. Registers and counters are kept.
     - ``chan_seq``
   * - ``DMA_CTRL.ENABLE`` cleared
     - No record starts. The record in flight finishes, and
       ``DMA_STATUS.IDLE`` rises once its last B response is back. Frames
       wait in their slots and are dropped for want of a slot once both are
       held.
     - ``top_srst_first_small`` (cleared in a burst)
   * - ``DMA_CTRL.STOP`` set
     - As above, and the ``DMA_IDLE`` interrupt is raised when the DMA goes
       from busy to idle.
     - ``dma``, ``top_axi_small``
   * - Ring initialization (a write of ``RING_BASE`` or ``RING_SIZE``, see
       Register map)
     - The ring's write pointer, sequence number and halt bits return to 0.
       A record of the ring in flight issues no further burst, finishes the
       bursts already on AW and is counted as a drop. The other rings carry
       on.
     - ``dma`` (in flight), ``top_axi_small`` (after a halt),
       ``top_scrub_large`` (rewrites that initialize nothing)
   * - ``MEAS_CTRL.PERIODIC`` cleared
     - The period counter is held at 0, so the next epoch comes
       ``MEAS_PERIOD`` samples after the bit is set again. The queue, the
       sequence number and the drop count are kept.
     - ``top_meas_trig_large``

APB transfers
-------------

The register block is an APB4 slave with a 12-bit byte address and 32-bit
data. Once reset is over, every transfer takes no wait states. Address bits
[1:0] and ``pprot`` are ignored. ``pstrb`` selects the byte lanes of a write,
and a lane whose strobe is low keeps its old value.

Read data is the register state during the setup cycle, sampled at the clock
edge that starts the access cycle. A hardware update made at that edge, such
as an interrupt event raised in the setup cycle, is returned by the next read
and not by this one. A write takes effect at the end of the access cycle, so a
read that follows it sees the new value. For example, if a read whose setup
cycle is cycle n is the first to return an interrupt bit, the event was raised
in cycle n - 1, and a W1C write of that bit meets the event when its setup
cycle is cycle n - 2.

An access to an address that holds no register completes with ``pslverr``
high. A read there returns zero and a write there changes nothing. The small
build has no channel 1 block and no ring 1, and their addresses are unmapped
there. A write to a read-only register is ignored without an error.

A write to ``TX_FIFO_DATA`` is the one access whose outcome depends on the
unit behind it. The word goes to the TX FIFO only if the FIFO can take it in
the access cycle (it is not full and the return link is not in reset).
Otherwise the access completes with ``pslverr`` high, the word is dropped and
``TX_CNT_REFUSED`` counts it. The byte strobes of a FIFO write are ignored.

Register map
------------

Access types are RW (read and write), RO (read only), W1C (write 1 to clear)
and W1P (write 1 to pulse, reads 0). Bits outside a register's mask read as
zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

========= ==================== ====== ========== ==================================
Offset    Name                 Access Reset      Contents
========= ==================== ====== ========== ==================================
0x000     ``ID``               RO     0x47425454 Block identifier
0x004     ``BUILD``            RO     see below  Build options and revision
0x008     ``IF_FCW``           RW     0x4A800000 IF carrier frequency word
0x00C     ``CODE_FCW``         RW     0x09973333 Nominal code rate word
0x010     ``IRQ_STATUS``       W1C    0x00000000 Interrupt status, bits [23:0]
0x014     ``IRQ_ENABLE``       RW     0x00000000 Interrupt enable, bits [23:0]
0x018     ``CH_ENABLE``        RW     0x00000000 Bit c is ``CH_CTRL.ENABLE`` of
                                                 channel c
0x01C     ``VERSION``          RO     0x00000102 [15:8] major, [7:0] minor
0x020     ``DMA_CTRL``         RW     0x00000000 [0] ENABLE, [1] STOP
0x024     ``DMA_STATUS``       RO     --         [0] IDLE, [6:4] HALT, [10:8] RANGE,
                                                 [14:12] PARITY, one bit a ring
0x028     ``SEU_PARITY``       RO     0x00000000 Parity errors, see Upset status
0x02C     ``SEU_ILLEGAL``      W1C    0x00000000 Illegal states, one bit a unit
0x030     ``SEU_ILLEGAL_CNT``  RO     0x00000000 Illegal states detected
0x034     ``SEU_BUF_ERR_CNT``  RO     0x00000000 Frames whose slot failed the CRC
                                                 recomputed by the DMA
0x040+16r ``RING_BASE``        RW     0x00000000 Ring r base address
0x044+16r ``RING_SIZE``        RW     0x00000000 Ring r size
0x048+16r ``RING_WPTR``        RO     0x00000000 Ring r write pointer, from the DMA
0x04C+16r ``RING_RPTR``        RW     0x00000000 Ring r read pointer, from software
0x070+4r  ``RING_DROP``        RO     0x00000000 Ring r drop counter
0x080     ``MEAS_CTRL``        RW     0x00000000 [0] PERIODIC, [1] EXTERNAL
0x084     ``MEAS_PERIOD``      RW     0x00014000 Epoch period in samples
0x088     ``MEAS_TRIG``        W1P    --         [0] take a record
0x08C     ``MEAS_DROP_CNT``    RO     0x00000000 Triggers dropped, queue full
0x090     ``MEAS_SEQ``         RO     0x00000000 [15:0] sequence number of the
                                                 snapshot
0x0A0+4j  ``MEAS_SNAP16``      RO     0x00000000 Word 16 + j (j = 0 to 2) of the
                                                 last record latched
0x0C0+4i  ``MEAS_SNAP``        RO     0x00000000 Word i (0 to 15) of the last
                                                 record latched
0x300     ``TX_CTRL``          RW     0x00000000 [0] ENABLE, [1] SRST,
                                                 [2] COMMIT (W1P), [3] SLAVE_EN,
                                                 [4] SLAVE_CH
0x304     ``TX_STATUS``        RO     --         Return-link status, with
                                                 COMMIT_PENDING in bit 3
0x308     ``TX_SF``            RW sh  0x000007FE [14:0] spreading factor
0x30C     ``TX_FRAME``         RW sh  0x00000400 [10:0] frame length in bytes
0x310     ``TX_CODE_TAPS``     RW     0x03A60204 Gold code taps, as ``CH_CODE_TAPS``
0x314     ``TX_CODE_INIT``     RW     0x015503FF Gold code initial states
0x318     ``TX_AMP``           RW     0x00000400 [10:0] DAC amplitude
0x31C     ``TX_FIFO_DATA``     WO     --         Next frame word, reads 0
0x320     ``TX_CNT_FRAMES``    RO     0x00000000 Data frames sent
0x324     ``TX_CNT_IDLE``      RO     0x00000000 Idle frames sent
0x328     ``TX_CNT_REFUSED``   RO     0x00000000 FIFO writes refused
0x32C     ``TX_CODE_PHASE``    RO     --         [9:0] chip, [23:16] fraction
                                                 in 1/256 chip, [31] SLAVED
0x330     ``TX_EPOCH``         RO     --         Return-link code epoch count
0x334     ``TX_COH_CTRL``      RW sh  0x00000000 [0] EN, [1] SIGN, [2] CH
0x338     ``TX_COH_RATIO``     RW sh  0x00DD00F0 [11:0] M, [27:16] N
0x33C     ``TX_COH_CWORD``     RW sh  0x00000000 Carrier constant word C
0x340     ``TX_COH_CNUM``      RW sh  0x00000000 [11:0] numerator K of C, over N
0x344     ``TX_CARR_PHASE``    RO     0x00000000 Return-link carrier phase P
========= ==================== ====== ========== ==================================

``BUILD`` holds the channel count in bits [1:0], the weak-search option in bit 4
and the revision (1) in bits [15:8]. It reads 0x00000112 in the large build and
0x00000101 in the small build.

``CH_ENABLE`` is a second view of the ``ENABLE`` bits of every channel's
``CH_CTRL``, so one write starts or stops several channels in the same cycle.
A write changes only ``ENABLE`` in each ``CH_CTRL`` word (and its parity bit)
and leaves the other bits of the word as they are. It takes effect at the end
of the access cycle, like a ``CH_CTRL`` write, and only if strobe 0 is set.
Bit 1 exists in the large build only and reads zero in the small build. A
read returns the stored ``ENABLE`` bits. The parity bit is inverted whenever
``ENABLE`` changes, so a ``CH_CTRL`` word that fails its parity check keeps
failing, and its error is neither cleared nor raised by a ``CH_ENABLE``
write. ``VERSION`` gives the release of the design, major number in
bits [15:8] and minor number in bits [7:0], so this release (1.2) reads
0x00000102.

A write of 1 to ``MEAS_TRIG`` bit 0 (with strobe 0 set) sends one register
trigger to the measurement latch, in the cycle after the access.

Ring 0 takes channel 0's frames, ring 1 channel 1's frames and ring 2 the
measurement records. A write to ``RING_BASE`` or ``RING_SIZE`` pulses the ring's
initialization in the cycle after the access if it changes the stored word,
if the ring is halted (``DMA_STATUS.HALT``) or if one of the ring's words
fails its parity check. A write of the value
already stored does nothing else, so software can rewrite the whole
configuration to repair upsets without losing a record. To restart a ring at
the same base and size, software writes ``RING_SIZE`` with 0 and then with the
size. The record format and the meaning of the pointers are given in the
back-end specification.

``TX_COH_CTRL``, ``TX_COH_RATIO``, ``TX_COH_CWORD`` and ``TX_COH_CNUM`` set
the return-link carrier (return-link specification, "Carrier"). ``EN`` turns
coherence on, ``SIGN`` makes the sign of the turnaround term negative and
``CH`` picks the receive channel whose carrier the return link follows (the
small build always follows channel 0). ``TX_CARR_PHASE`` reads the carrier
phase ``P`` like every other word, as it was in the read's setup cycle. So the
read right after the write that releases ``TX_CTRL.SRST`` returns 0, since the
first step of ``P`` is made at the end of that setup cycle, and a read one
cycle later returns ``C``.

Channel registers
~~~~~~~~~~~~~~~~~

Channel c's block starts at 0x100 + 0x100·c. The offsets below are relative to
it. Shadowed registers are described in the next section.

====== ================== ====== ========== ========== ========================
Offset Name               Access Reset      Mask       Notes
====== ================== ====== ========== ========== ========================
0x00   ``CH_CTRL``        RW     0x00000000 0x000000F3 [0] ENABLE, [1] SRST,
                                                       [2] COMMIT (W1P),
                                                       [5:4] ACQ_SEL,
                                                       [6] WEAK_FALLBACK,
                                                       [7] DELIVER_FAILED
0x04   ``CH_STATUS``      RO     --         --         From the channel, with
                                                       COMMIT_PENDING in bit 8
0x08   ``CH_SF``          RW sh  0x0001000C 0x0F077FFF [14:0] spreading factor,
                                                       [18:16] SYM_PASSES,
                                                       [27:24] link words
0x0C   ``CH_SRCH``        RW sh  0x00082325 0x00FFFF37 Search settings
0x10   ``CH_THETA``       RW sh  0x00004CCD 0x0000FFFF Search threshold
0x14   ``CH_SRCH_CODE``   RW sh  0x00000000 0x000003FF Search start chip
0x18   ``CH_CODE_TAPS``   RW     0x03A60204 0x03FF03FF Gold code taps
0x1C   ``CH_CODE_INIT``   RW     0x03FF03FF 0x03FF03FF Gold code initial states
0x20   ``CH_FLL``         RW sh  0x28083CC0 0xFFFFFFFF FLL settings
0x24   ``CH_LOOP0``       RW sh  0x30000240 0xFFFFFFFF Loop gains
0x28   ``CH_LOOP1``       RW sh  0x08440880 0xFFFFFFFF Loop gains
0x2C   ``CH_LOOP2``       RW sh  0x3FB85B6C 0xFFFFFFFF Aiding and lock detectors
0x30   ``CH_AGC``         RW     0x01000008 0x0FFF0F3F AGC settings
0x34   ``CH_TRK``         RW sh  0x0000000D 0x03FF001F Correlator spacing, dump
0x38   ``CH_LIMITS``      RW     0x10104010 0xFFFFFFFF Sequencer limits
0x3C   ``CH_FRAME``       RW sh  0x20320400 0x3FF777FF Frame length, tolerances,
                                                       node window, resync
0x40   ``CH_AOS``         RW sh  0x00000001 0x0001FF03 AOS header check
0x44   ``CH_DOPPLER``     RO     --         --         Doppler word
0x48   ``CH_CODE_RATE``   RO     --         --         Code rate word
0x4C   ``CH_CODE_PHASE``  RO     --         --         Code phase
0x50   ``CH_SRCH_RESULT`` RO     --         --         Last search result
0x54   ``CH_DOP_CENTRE``  RW     0x00000000 0xFFFFFFFF Doppler centre word
0x58   ``CH_AGC_GAIN``    RO     --         --         AGC gain
0x60   ``CNT_FRAMES``     RO     0x00000000 --         Frames that passed both
                                                       checks, delivered or
                                                       dropped
0x64   ``CNT_CRC_FAIL``   RO     0x00000000 --         Frames with a CRC error
0x68   ``CNT_HDR_FAIL``   RO     0x00000000 --         Frames with a header error
0x6C   ``CNT_DROP_SLOT``  RO     0x00000000 --         Frames dropped, no slot
0x70   ``CNT_DROP_LOCK``  RO     0x00000000 --         Frames dropped on lock loss
0x74   ``CNT_DROP_FAIL``  RO     0x00000000 --         Failed frames dropped
0x90   ``CNT_RESYNC``     RO     0x00000000 --         Symbol edge searches
                                                       restarted without frame
                                                       lock
0x94   ``CNT_TC_CLTU``    RO     0x00000000 --         CLTUs started
0x98   ``CNT_TC_CB_OK``   RO     0x00000000 --         Codeblocks accepted
0x9C   ``CNT_TC_CB_CORR`` RO     0x00000000 --         Codeblocks corrected
0xA0   ``CNT_TC_CB_REJ``  RO     0x00000000 --         Codeblocks rejected,
                                                       other than an exact tail
0xA4   ``CNT_TC_ABANDON`` RO     0x00000000 --         CLTUs abandoned, no
                                                       free slot
0xA8   ``CNT_TC_EMPTY``   RO     0x00000000 --         CLTUs ended without an
                                                       accepted codeblock
0x5C   ``CH_WEAK_RESULT`` RO     --         --         Last weak-search result
0x78   ``CH_WEAK0``       RW sh  0x05002080 0xFFFFFFFF [7:0] PARTS (P),
                                                       [15:8] BITS (Q),
                                                       [31:16] ALPHA
0x7C   ``CH_WEAK1``       RW sh  0x01040000 0x0F3F3F3F [5:0] BLOCKS,
                                                       [13:8] BLOCK_START,
                                                       [21:16] SUBBANDS,
                                                       [27:24] VERIFY
0x80   ``CH_WEAK2``       RW sh  0x0099999A 0xFFFFFFFF Sub-band step, Doppler
                                                       word LSBs
0x84   ``CH_WEAK_PEAK``   RO     --         --         Largest cell of the
                                                       last dwell
0x88   ``CH_WEAK_MEAN``   RO     --         --         Cell mean of the last
                                                       dwell
0x8C   ``CH_WEAK_SPREAD`` RO     --         --         Cell mean absolute
                                                       deviation of the last
                                                       dwell
====== ================== ====== ========== ========== ========================

The weak-search registers exist in the large build only, and their addresses
are unmapped in the small build. Their fields are defined in the weak-signal
search specification.

The fields of the configuration registers are defined in the unit
specifications and in ``sw/gb_ttc_regs.h``. ``CH_DOP_CENTRE`` holds a
Doppler word, two's complement, in the units of ``CH_DOPPLER``. It reads back
as written. The channel copies it into the Doppler word on every entry into
FREQ_ACQ or WEAK_SEARCH, so a write takes effect at the next attempt and
never moves the word of an attempt in progress. ``CH_CTRL`` bit 3 reads zero. The
small build stores ``ACQ_SEL`` and ``WEAK_FALLBACK`` as written, but it has no
weak search, so software must not select it there.

``CH_SF`` bits 14:0 hold the spreading factor and bits 18:16 ``SYM_PASSES``,
which sets how long symbol sync looks at the final level of its edge search,
the level that places the edge to one chip. That level counts
64·2^min(``SYM_PASSES``, 4) symbols, so 64, 128, 256, 512 or 1,024, and
values 5 to 7 count as 4. The earlier levels of a long symbol keep 64 each.
More passes make a lock on a wrong chip rarer at low SNR and delay the lock by
as many symbols. For example, at SF 12 ``SYM_PASSES`` = 2 gives lock about 256
symbols after the search starts, against 64 with ``SYM_PASSES`` = 0. Both
fields take effect at a commit, and a commit that changes either one restarts
symbol sync. The tracking specification gives the search.

``CH_SF`` bits 27:24 are the channel's link words, which the telecommand
specification defines:

===== ================ ======================================================
Bit   Name             Meaning when set
===== ================ ======================================================
24    ``TC_MODE``      The channel carries telecommand CLTUs, not AOS frames
25    ``TC_SEC``       Single-error correction (clear: error detection only)
26    ``TC_DERAND``    The CLTUs are randomized, the decoder derandomizes
27    ``TC_START_TOL`` The start sequence is accepted with one bit in error
===== ================ ======================================================

They reset to 0, so a channel carries AOS frames until software commits
``TC_MODE``. Like the other bits of ``CH_SF`` they apply at a commit, and a
commit that changes any of them is a rate switch: it restarts symbol sync, node
sync and frame sync, and it ends a CLTU in progress.

``CH_FRAME`` bits 29:26 hold ``RESYNC``, the limit of the symbol-sync
recovery. While the channel is in TRACK with symbol sync locked and frame sync
not locked, the channel counts frame periods of 2·(8L + 32) coded symbols,
where L is the frame length in bytes as frame sync clamps it. When ``RESYNC``
periods pass without frame lock, symbol sync drops its edge and searches
again, node sync and frame sync restart with it, and ``CNT_RESYNC`` counts the
event. The count of periods starts again at the next symbol lock and after
every frame lock, and ``RESYNC`` = 0 turns the recovery off. It is also off
while the active ``CH_SF.TC_MODE`` is set, because a telecommand channel
never reaches frame lock. Symbols of
PULL_IN are not counted, because frame sync runs only in TRACK. The reset
value of 8 gives frame sync room for a node-sync slip and several markers
before the edge is doubted. The tracking specification gives the rule cycle
by cycle.

The counters and ring drop counters are 32 bits wide and wrap. They are
cleared only by a hard reset, so they survive a channel soft reset.

The read-only channel words are laid out as below. Bits not listed read zero.

=================== ======= ===================================================
Register            Bits    Content
=================== ======= ===================================================
``CH_STATUS``       2:0     Sequencer state (IDLE 0, FREQ_ACQ 1, CODE_SEARCH 2,
                            WEAK_SEARCH 3, PULL_IN 4, TRACK 5, HOLDOFF 6)
``CH_STATUS``       4       ``SRST_ACK``, every shared unit has acknowledged
                            the channel's abort
``CH_STATUS``       5       ``FREQ_LOCK``, frequency lock of the FLL
``CH_STATUS``       6       ``CODE_LOCK``, code lock detector
``CH_STATUS``       7       ``CARR_LOCK``, carrier lock detector
``CH_STATUS``       8       ``COMMIT_PENDING``
``CH_STATUS``       9       ``SEARCH_FAIL``, a search failed (held until a
                            search hands over or the channel is reset)
``CH_STATUS``       10      ``SYM_LOCK``, symbol sync has found the edge
``CH_STATUS``       11      ``FRAME_LOCK``, frame sync is locked
``CH_STATUS``       12      ``POLARITY``, the ASM was found inverted
``CH_STATUS``       13      ``NODE_LOCK``, decoder node sync
``CH_STATUS``       14      ``TC_DECODE``, the telecommand decoder is inside a
                            CLTU (0 while it searches for a start sequence)
``CH_STATUS``       15      ``TC_INVERT``, the CLTU being decoded began with the
                            complemented start sequence
``CH_DOPPLER``      31:0    Doppler word, two's complement, in carrier FCW LSBs
                            of the ADC alias
``CH_CODE_RATE``    31:0    Code-rate offset from the loop processor, two's
                            complement, added to ``CODE_FCW``
``CH_CODE_PHASE``   9:0     Chip index of the prompt code NCO, 0 to 1,022
``CH_CODE_PHASE``   23:16   Chip fraction in 1/256 chip
``CH_SRCH_RESULT``  9:0     Handoff chip of the last search job
``CH_SRCH_RESULT``  23:16   Handoff fraction of the last search job
``CH_SRCH_RESULT``  31      The last search job found the code
``CH_AGC_GAIN``     11:0    AGC gain in use
=================== ======= ===================================================

``CH_CODE_PHASE`` is sampled from the code NCO in the setup cycle of the
read, like every other register, so two reads of it are never from the same
cycle. The code phase taken together with other quantities in one cycle is
read from a measurement record or from ``MEAS_SNAP``.

Shadowed registers and commit
-----------------------------

The rate registers marked "sh" have two copies. A write goes to the shadow
copy, and a read returns the shadow copy. The channel runs on the active copy,
which changes only on a commit. This lets software change SF, the search and
loop settings and the frame settings together, at a symbol boundary.

A write of 1 to ``CH_CTRL.COMMIT`` (with strobe 0 set) sets the channel's
commit-pending flag at the end of the access cycle. ``CH_STATUS.COMMIT_PENDING``
shows the flag. The register block ORs the flag into bit 8 of the status word,
and the channel keeps its own bit 8 at zero. The copy takes place at the end of
the first later cycle in which the flag is set and either the channel's
sequencer is not in TRACK or ``sym_boundary`` of the channel is high. In that
cycle the flag clears, and in the next cycle the new active values appear on
the channel's configuration outputs. So a commit outside TRACK takes effect
two cycles after its access cycle, and a commit in TRACK takes effect one
cycle after the next symbol boundary.

The copy restarts symbol sync, node sync and frame sync with a one-cycle
``reg_commit_apply`` pulse, in the cycle in which the new values appear, only
if it changes at least one bit of the active ``CH_SF``, ``CH_FRAME`` or
``CH_AOS``. A commit that leaves those three words as they were gives no
pulse, and the other new values simply take effect. Software can therefore
rewrite the whole configuration from time to time to repair upsets, and a
rewrite of unchanged words costs no frame and no lock. The code and carrier
loops are never restarted by a commit. Their NCOs run on, so a new SF keeps
code and carrier phase continuous.

For example, software in TRACK writes a new ``CH_SF`` and ``CH_FRAME`` and
then sets ``COMMIT``. ``CH_STATUS`` reads with bit 8 set until the next symbol
boundary, and the symbol sync, node sync and frame sync restart on the new
rate from the cycle of the apply pulse.

A shadow write whose access cycle is the cycle of the copy reaches only the
shadow. The active copy takes the old shadow value, and the new one waits for
the next commit. A ``COMMIT`` write in the cycle of a copy leaves the flag set,
so a second copy follows.

``CH_WEAK0`` to ``CH_WEAK2`` of the large build are shadowed in the same way
and move with the same commit.

``CH_CODE_TAPS``, ``CH_CODE_INIT``, ``CH_AGC``, ``CH_LIMITS`` and
``CH_DOP_CENTRE`` and the global registers have one copy and take effect at
the end of the access cycle.

The return link has its own commit. ``TX_SF`` and ``TX_FRAME`` are written to
a shadow copy, and a write of 1 to ``TX_CTRL.COMMIT`` sets the return link's
commit-pending flag, shown in ``TX_STATUS.COMMIT_PENDING``. The copy takes
place at the end of the first later cycle in which the flag is set and the
modulator marks a frame boundary. The modulator marks the first cycle of every
frame and every cycle in which no frame is being sent, so a commit while a
frame is on air waits for its end, even after ``TX_CTRL.ENABLE`` is cleared. The same
rules as above hold for a shadow write or a ``COMMIT`` write in the cycle of
the copy.

The same ``COMMIT`` write also sets the carrier's own pending flag, shown in
``TX_STATUS.COH_PENDING`` and ORed into ``TX_STATUS.COMMIT_PENDING``. The
carrier words ``TX_COH_CTRL``, ``TX_COH_RATIO``, ``TX_COH_CWORD`` and
``TX_COH_CNUM`` move to their active copies together, with their parity
bits, at the end of the load cycle of the carrier's commit job, and are used
from the next cycle, at most 108 cycles after the ``COMMIT`` write. While
``COH_PENDING`` is set, a write to one of the four words completes with
``pslverr`` and changes nothing. A read returns the shadow copy as for the
other shadowed words. Software waits for ``COH_PENDING`` to clear before it
writes the next set.

Interrupts
----------

``IRQ_STATUS`` has one bit per source. A bit is set by its event and cleared by
writing 1 to it. Every bit reads 0 from a hard reset until its event first
occurs. That includes ``ILLEGAL_STATE``, since every unit's illegal-state check
looks only at registers that the hard reset sets. ``irq`` is high while any
bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set. Channel c's sources are at
bit 8·c + n.

===== ======================= ================================================
Bit   Source                  Event
===== ======================= ================================================
n = 0 ``FRAME``               A frame or telecommand record of the channel
                              has been written
n = 1 ``TRACK``               The channel entered TRACK
n = 2 ``LOCK_LOSS``           The channel lost lock
n = 3 ``SEARCH_FAIL``         A search ended without acceptance
n = 4 ``HOLDOFF``             The channel entered HOLDOFF
n = 5 ``DROP``                A frame of the channel was dropped, or a CLTU
                              was abandoned
n = 6 ``RING_ERROR``          An AXI error response halted the channel's ring
n = 7 ``SRST_DONE``           Every abort of a soft reset is acknowledged
16    ``MEAS``                A measurement record has been written
17    ``MEAS_RING_ERROR``     An AXI error response halted the measurement ring
18    ``MEAS_DROP``           A measurement was dropped
19    ``DMA_IDLE``            ``DMA_STATUS.IDLE`` rose while ``DMA_CTRL.STOP`` was set
20    ``PARITY``              A register word failed its parity check
21    ``ILLEGAL_STATE``       A state register held an illegal value
22    ``BUF_ERROR``           The DMA found a frame slot whose CRC no longer
                              matches
23    ``TX_SLOT_FREE``        A data frame has been sent and its TX FIFO slot
                              is free
===== ======================= ================================================

Bits 8 to 15 never set in the small build.

DMA quiesce and hard reset
--------------------------

AXI has no way to cancel a burst. A hard reset in the middle of a burst leaves
the interconnect or memory owed write beats, and the first beats after reset
would complete the old burst. So ``rst_n`` must also reset the AXI
interconnect, and software must quiesce the DMA before a planned reset:

#. Set ``DMA_CTRL.STOP``.
#. Wait until ``DMA_STATUS.IDLE`` reads 1, or until the ``DMA_IDLE``
   interrupt. The DMA then has no burst and no response outstanding. The
   interrupt is raised only when the DMA goes from busy to idle with the stop
   set, so a stop of a DMA that is already idle raises none and software
   reads ``DMA_STATUS`` first.
#. Assert ``rst_n`` for the block and the interconnect together.

A ring that receives an error response halts and shows it in its bit of
``DMA_STATUS.HALT``. A ring is also halted by the upset protection, as Upset
status describes. How a halted ring is restarted is given in the back-end
specification.

The DMA recovers from an illegal value of its own state register without a
reset. It sends every W beat it still owes with ``wstrb`` zero and the right
``wlast``, takes every outstanding B response, halts the rings that had
records in flight without moving their write pointers, and then goes idle.
So the interconnect never waits for beats, and software sees the event in
``SEU_ILLEGAL`` bit 9 and the halted rings in ``DMA_STATUS``.

Measurement record
------------------

A measurement record carries 19 payload words, so its DMA record is 84 bytes
(the two header words and the payload). Words 0 to 15 are readable as
``MEAS_SNAP0`` to ``MEAS_SNAP15`` and words 16 to 18 as ``MEAS_SNAP16`` to
``MEAS_SNAP18``. Every field refers to one ADC sample, as
the measurement specification states. Channel c's five words start at word
2 + 5·c. In the small build the channel 1 words read zero.

====== ======= ===========================================================
Word   Bits    Content
====== ======= ===========================================================
0      31:0    Sample counter, bits 31:0
1      15:0    Sample counter, bits 47:32
1      16      Periodic trigger
1      17      External trigger
1      18      Register trigger
c+0    31:0    Code epoch count of channel c
c+1    9:0     Chip index, 0 to 1,022
c+1    23:16   Chip fraction in 1/256 chip
c+1    26:24   Sequencer state, as ``CH_STATUS``
c+1    27      Code lock
c+1    28      Carrier lock
c+1    29      Frame lock
c+1    30      Channel in soft reset
c+1    31      Channel present in the build
c+2    31:0    Doppler phase, integer cycles
c+3    31:0    Doppler phase, fraction of a cycle
c+4    31:0    Doppler word
12     9:0     Return-link chip index
12     23:16   Return-link chip fraction in 1/256 chip
12     31      Return link slaved to its receive channel
13     31:0    Return-link code epoch count
14     15:0    Triggers dropped so far, low 16 bits
15     15:0    Sequence number, records latched since reset, modulo 65,536
16     31:0    Return-link carrier phase ``P``
17     31:0    Followed Doppler word ``D_src`` of the carrier
18     11:0    Carrier residue ``r``
18     28      Carrier channel ``CH`` (0 in the small build)
18     29      Carrier error sum ``S`` not 0, a repayment is pending
18     30      Carrier follows its channel
18     31      Coherence on (active ``EN``)
====== ======= ===========================================================

The carrier fields are the carrier unit's values in the take cycle. For two
records at samples *t1* < *t2* with the carrier following in every cycle
from *t1 - 1* to *t2 - 1*, no carrier commit between them and bit 29 clear
in both, ``N·(P2 - P1) + r2 - r1 = σ·M·(Φ2 - Φ1 - D2 + D1) + (N·C + K)·(t2 - t1)``
modulo ``N·2^32``, where ``Φ`` is the followed channel's Doppler phase
(words c+2 and c+3, in 2^-32 cycle) and ``D`` is word 17. So software and the
tests check the turnaround ratio from records alone.

Telecommand record
------------------

A channel in telecommand mode delivers each CLTU through its frame ring as one
or more records, the pieces of the CLTU, of at most 146 codeblocks (1,022
octets) each. A piece's payload is the derandomized information octets of its
codeblocks in order, 7 per codeblock, so its length is 7 times its codeblock
count. The record has the layout of a frame record (back-end specification,
"Records"), with bit 18 of header word 0 set to mark it as telecommand, and
header word 1 holds the telecommand status word below. The telecommand
specification gives when pieces are closed and offered.

====== ====================================================================
Bits   Content
====== ====================================================================
7:0    Codeblocks in the piece, 1 to 146
8      Channel
9      Buffer error, set by the DMA when the octets read from the slot no
       longer give the piece's CRC
10     The CLTU began with the complemented start sequence, so its bits were
       inverted
11     Last piece of the CLTU
14:12  End cause, 0 in every piece but the last (see below)
15     1, telecommand status word
23:16  Codeblocks of the piece that were corrected
27:24  Piece index within the CLTU, modulo 16
31:28  CLTU sequence number of the channel, modulo 16
====== ====================================================================

===== ============== ========================================================
Cause Name           The CLTU ended because
===== ============== ========================================================
1     ``TAIL``       a codeblock was rejected that equals the tail sequence
2     ``REJECT``     a codeblock was rejected that is not the tail sequence
3     ``SYM_LOSS``   symbol sync lost its lock
4     ``TRACK_LOSS`` the channel left TRACK
5     ``ABORT``      the channel was aborted or soft reset
6     ``COMMIT``     a commit changed the channel's link words or rate
7     ``UPSET``      the decoder found an illegal value in its channel context
===== ============== ========================================================

The CLTU sequence number counts the CLTUs started on the channel since the hard
reset, so a jump between two records shows CLTUs that wrote no record or were
abandoned, which ``CNT_TC_EMPTY`` and ``CNT_TC_ABANDON`` count. An abandoned
CLTU has no last piece.

Upset status
------------

Every writable register word carries one parity bit, written with the word.
Both copies of a shadowed word are checked, and the active copy takes its
parity bit from the shadow at a commit, so a shadow word that is already
upset stays visible after the copy. The block keeps running on a failing word
as it is. The on-board software holds the configuration and repairs a word by
writing it again.

The global, ring and return-link words are checked in every cycle. The words
of the channel groups are checked by a scrub, which borrows the register read
mux. The mux belongs to the bus in the setup cycle of a read and in the access
cycle of a write, and each of the remaining cycles is a turn of the scrub.
The scrub has a position that runs from 0 to 33 and wraps, the same for both
channels and both builds, and moves on after each turn. In a turn it samples
the word of each channel group whose number equals the position, with its
parity bit, and it checks the sample in the next cycle.

``SEU_PARITY`` reports the failures:

====== ====================================================================
Bits   Content
====== ====================================================================
4:0    One bit per word group (0 global, 1 rings, 2 channel 0, 3 channel 1,
       4 return link), set while any word of the group has failed since it
       was last written
13:8   Number of the first failing word, within its group
18:16  Group of the first failing word
31     Bits 13:8 and 18:16 are valid
====== ====================================================================

An upset shows in the cycle after the clock edge that stores it. A word
checked in every cycle has its error set at the end of that cycle. A channel
word has its error set at the end of the cycle that follows the first turn at
its number from the upset on. With the bus idle every cycle is a turn, so this
is at most 35 cycles after the upset (on the 35th clock edge, when the position
had just passed the word). The bus takes at most one cycle of each transfer
and never more than two cycles in a row, so under any traffic the error is set
at most 70 cycles after the upset. An upset that is rewritten before its error
is set is never reported, and this includes a write of the word (or the commit
of an active copy) in the turn that samples it or in the cycle after. The
error is cleared by a write of the word, whatever the strobes, or for an
active copy by the commit that copies its shadow. ``SEU_PARITY`` bits [4:0]
clear once every failing word of the group has been rewritten. The first word is taken when an error appears
while no group bit is set, and it is held, with bit 31, until every group bit
has cleared again. The ``PARITY`` interrupt is raised once for each word when
its error appears.

The words of each group are numbered as below. Numbers not listed are never
used, and the small build has no channel 1 group, no ring 1 words and no
weak-search words.

========== ====== ==========================================================
Group      Number Word
========== ====== ==========================================================
0 global   0      ``IF_FCW``
0 global   1      ``CODE_FCW``
0 global   2      ``IRQ_ENABLE``
0 global   3      ``DMA_CTRL``
0 global   4      ``MEAS_CTRL``
0 global   5      ``MEAS_PERIOD``
1 rings    3r     ``RING_BASE`` of ring r
1 rings    3r+1   ``RING_SIZE`` of ring r
1 rings    3r+2   ``RING_RPTR`` of ring r
2+c        0      ``CH_CTRL``
2+c        1-11   Shadow copies of ``CH_SF``, ``CH_SRCH``, ``CH_THETA``,
                  ``CH_SRCH_CODE``, ``CH_FLL``, ``CH_LOOP0``, ``CH_LOOP1``,
                  ``CH_LOOP2``, ``CH_TRK``, ``CH_FRAME``, ``CH_AOS``, in this
                  order
2+c        12-22  Active copies of the same words, in the same order
2+c        23-27  ``CH_CODE_TAPS``, ``CH_CODE_INIT``, ``CH_AGC``,
                  ``CH_LIMITS``, ``CH_DOP_CENTRE``
2+c        28-30  Shadow copies of ``CH_WEAK0`` to ``CH_WEAK2`` (large build)
2+c        31-33  Active copies of ``CH_WEAK0`` to ``CH_WEAK2`` (large build)
4 return   0      ``TX_CTRL``
4 return   1      Shadow copy of ``TX_SF``
4 return   2      Shadow copy of ``TX_FRAME``
4 return   3      Active copy of ``TX_SF``
4 return   4      Active copy of ``TX_FRAME``
4 return   5      ``TX_CODE_TAPS``
4 return   6      ``TX_CODE_INIT``
4 return   7      ``TX_AMP``
4 return   8-11   Shadow copies of ``TX_COH_CTRL``, ``TX_COH_RATIO``,
                  ``TX_COH_CWORD``, ``TX_COH_CNUM``, in this order
4 return   12-15  Active copies of the same words, in the same order
========== ====== ==========================================================

For example, an upset in bit 5 of channel 1's active ``CH_LOOP1`` reads as
``SEU_PARITY`` = 0x80031208 (group bit 3, word 18, group 3, valid), and the
next commit of channel 1 clears it if the shadow ``CH_LOOP1`` is intact.

A failing ``RING_BASE``, ``RING_SIZE`` or ``RING_RPTR`` also halts its ring in
the DMA, in the cycle the upset shows, so that no record is written with a
wrong address. The DMA forms its AXI addresses from these words, so they are
not left to the scrub, whose delay would let a burst go out to a wrong
address first. The ring's ``HALT`` and ``PARITY`` bits of ``DMA_STATUS`` are
set and its ``RING_ERROR`` (or ``MEAS_RING_ERROR``) interrupt is raised, as
for an error response. Software rewrites the word and then initializes the
ring by writing its base or size, which the halt allows even with an unchanged
value. An initialization while the word still fails halts the ring again.

``SEU_ILLEGAL`` has one W1C bit for each checked state machine: 0 and 1 the
sequencers of channels 0 and 1, 2 the FFT arbiter and engine control, 3
frequency acquisition, 4 the N-segment search, 5 the weak search, 6 the loop
processor, 7 the Viterbi decoder, 8 frame sync, 9 the DMA, 10 the
measurement latch, 11 the return link, 12 the register block, 13 the
return-link carrier's engine and 14 the telecommand decoder. A bit is
set by its unit's detection and cleared by writing 1, and a detection in the
cycle of the clear wins. ``SEU_ILLEGAL_CNT`` counts every detection, so two
units in one cycle add 2. The register block has no state machine (its only
control flops are the ready flag, the commit flags and the scrub position,
which passes 33 and wraps by itself), so bit 12 stays 0.
``SEU_BUF_ERR_CNT`` counts the frames whose slot failed the CRC recomputed by
the DMA. The three counters are 32 bits wide, wrap, and are cleared only by a
hard reset.

``DMA_STATUS`` bits [10:8] show the rings halted by the address range check
and bits [14:12] the rings halted by a parity error on their base, size or
read pointer. Both sets of bits, like ``HALT``, are cleared by the ring's
initialization. A ring halted by the DMA's own recovery from an illegal
state shows only its ``HALT`` bit.

Collisions
----------

The table lists every case where two requests can meet on one resource, and
the outcome.

=========================================== =====================================
Case                                        Outcome
=========================================== =====================================
Both channels request the FFT engine in the Round robin: the channel after the
same cycle                                  one granted last gets the engine,
                                            channel 0 if none has been granted
                                            since reset. After any FLL job, a
                                            waiting weak-search job gets one
                                            whole bit first.
A weak-search request in the cycle after    The request is refused and the bit
the weak search's own release, while an     is lost to the weak search. The FLL
FLL request has waited through the release  grant pulses in the next cycle.
Both channels request the code search       Round robin over whole searches.
A measurement trigger and an FFT request    Independent. The trigger latches
in the same cycle                           every channel in one cycle, whatever
                                            the FFT engine does.
A commit while a search runs                The search latches N, K, theta and
                                            its verification settings at job
                                            start, so the new values apply from
                                            the next job.
A W1C write and an event on the same        The event wins and the bit stays set.
interrupt bit in one cycle
A counter read and a counter event in       The read returns the count before the
the access cycle                            event.
A write to a read-only register or counter  Ignored, the hardware update goes on.
A ``CH_ENABLE`` write that sets the enable  Both sequencers enter FREQ_ACQ and
of both channels while both are in IDLE     raise their FFT requests in the second
                                            cycle after the access cycle. If no
                                            weak-search job holds or waits for
                                            the engine, the arbiter grants it in
                                            the next cycle to the channel after
                                            the one it granted last (channel 0
                                            if it has granted none since reset),
                                            and the other channel waits for the
                                            release.
A measurement epoch in the cycle of those   The record is taken in the next cycle
two FFT requests                            and holds FREQ_ACQ as the state of
                                            both channels, with their code and
                                            Doppler values of that cycle. The
                                            grant has no effect on the record.
A shadow write and a commit copy in one     The copy takes the old shadow value.
cycle
A ``COMMIT`` write and a commit copy in     The flag stays set and a second copy
one cycle                                   follows.
A write to ``TX_FIFO_DATA`` with the FIFO   ``pslverr``, the word is dropped and
full or the return link in reset            ``TX_CNT_REFUSED`` counts it.
A write to a ``TX_COH_*`` word while        ``pslverr``, the word keeps its value.
``TX_STATUS.COH_PENDING`` is set
An upset of a register word and a write of  The write wins, and the word has no
the word in one cycle                       error.
An illegal-state detection and a W1C write  The detection wins and the bit stays
of its ``SEU_ILLEGAL`` bit in one cycle     set.
=========================================== =====================================

The shared units, the frame buffer, the DMA, the measurement queue and the
TX FIFO meet requests as below. The unit specifications give the full rules.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Both channels request the weak search (large build)
     - Round robin over whole searches, starting after the channel served
       last, and at channel 0 after reset.
   * - Dumps of both channels reach the loop processor in one cycle
     - Both are served, and which channel goes first is free. Each dump is
       in its holding register at most 14 cycles after it arrives (8 for a
       lone dump), and each channel's Doppler word and code offset are
       written at most 60 cycles after its dump.
   * - Symbols of both channels reach the Viterbi decoder in one cycle
     - Each goes into its channel's symbol FIFO, and the order of the two
       channels' steps is free. While both channels have decoded bits
       waiting, the output alternates bit by bit.
   * - A symbol arrives in the cycle of its channel's restart pulse (a rate
       commit that changes ``CH_SF``, ``CH_FRAME`` or ``CH_AOS``)
     - The symbol is dropped, and the next pair starts with the symbol after
       it.
   * - A frame sync write and a DMA read of the frame buffer in one cycle
     - The write takes the port. The read is accepted in the next cycle
       without a write.
   * - A frame sync write, a telecommand decoder write and a DMA read of the
       frame buffer in one cycle
     - Frame sync's write takes the port, the decoder's write follows in
       the next cycle without a frame sync write, and the read in the first
       cycle with neither.
   * - A frame starts in the cycle in which the DMA frees the slot it needs
     - The frame takes the slot.
   * - A telecommand codeblock needs a new slot in the cycle in which the
       DMA frees that slot
     - The slot counts as free in that cycle, so the codeblock takes it and
       the CLTU goes on.
   * - Complete frames or telecommand pieces of both channels wait for the
       DMA
     - The channel that was not taken last goes first.
   * - A telecommand piece waits for room in its ring while frames or pieces
       of the other channel and measurement records wait
     - The DMA hands the piece back in its check cycle, and the other
       channel's offer and the measurement records are taken meanwhile. The
       piece is offered again every three cycles or so, never dropped for
       lack of room, and written at the first check that finds room. A
       CLTU of that channel that needs a new slot meanwhile is abandoned.
   * - A frame and a measurement record wait for the DMA
     - They alternate. The order between rings is free, and the records of
       each ring stay in order.
   * - A ``RING_RPTR`` write in the cycle in which the DMA checks the room
       for a new record of that ring
     - The check uses the old pointer, because the write takes effect at the
       end of its access cycle. A check in any later cycle uses the new one.
   * - A ring initialization while a record of that ring is in flight
     - The record issues no further burst, finishes the bursts already on
       AW at the old addresses and is counted as a drop. The ring is not
       halted.
   * - Periodic, external and register triggers in one detect cycle
     - One record with bits 16, 17 and 18 of word 1 set, counted once in the
       sequence number, or once in ``MEAS_DROP_CNT`` if the queue is full.
   * - A trigger in a cycle that starts with two records in the measurement
       queue, also when the DMA takes a record in that cycle
     - The trigger is dropped. ``MEAS_DROP_CNT`` counts it and ``MEAS_DROP``
       is raised, and the snapshot and sequence number stay as they were.
   * - An APB write to the TX FIFO and the modulator's read of a word in one
       cycle
     - The write takes the RAM port and the read waits. Every read completes
       within two cycles, well ahead of the bit that needs it.
   * - A TX FIFO write completes a frame in the cycle of the modulator's
       decision for the next frame
     - The frame waits for the frame after, so an idle frame or the other
       waiting frame is sent first.
   * - A write of a channel register word, or the commit of an active copy,
       in the cycle in which the scrub samples the word or in the cycle
       after
     - The sample is dropped, and an upset of the word before the write is
       never reported. An APB write never falls in a scrub turn, because the
       bus owns the read mux in the access cycle of a write.
   * - A channel's abort (soft reset, disable or fault) and the FFT
       arbiter's decision or grant for that channel
     - A channel whose abort is high in the decision cycle is not granted.
       An abort that rises in the grant cycle or later stops the job at
       once, frees the engine in the next cycle and gives no ``fft_done`` and
       no Doppler step.
   * - A channel's abort and the start of its code search job
     - A channel is not granted while its abort is high. An abort of the
       served channel stops the job in the same cycle, with no
       ``srch_done``, slew or observation.
   * - A channel's abort and a weak-search bit start
     - The bit request of that cycle is withdrawn and ``weak_release``
       pulses, so a waiting FLL request is granted two cycles after the
       abort rises if the engine is free.
   * - A channel's abort with a dump waiting in the loop processor
     - The dump gives no Doppler word and no code offset. The other
       channel's dumps are served as usual.
   * - A channel's abort and a frame in progress in frame sync
     - The frame is dropped and counted in ``CNT_DROP_LOCK``. Frames that are
       already complete are delivered.
   * - A measurement trigger while a channel is in soft reset
     - A record is taken. The channel's fields show bit 30 set and the lock
       bits at 0.
   * - A Doppler word change of the followed channel in the cycle a carrier
       commit job starts
     - The job takes the word of that cycle, the one before the change, and
       the changed word starts a compare job after the commit, so it is in
       use at most 108 cycles later. The difference meanwhile goes into
       ``S`` and is repaid, so no phase is lost.
   * - A TX soft reset in the cycle of a Doppler word change, or in the
       middle of a carrier job
     - The reset wins. The job ends without a load, ``P``, ``r``, ``q``,
       ``s``, ``D_div``, ``S`` and ``D_src`` are 0 at the end of the cycle,
       and the word change is seen only after the reset, if the channel
       still follows.
   * - A carrier commit that changes ``CH`` while the channel it selects
       loses lock (large build)
     - The commit job takes the new channel's word if that channel is in
       TRACK with carrier lock in the job's start cycle, and the held word
       otherwise. From the effect cycle the carrier follows the new channel
       whenever it is locked and holds otherwise, so a loss of lock of
       either channel during the job never mixes one channel's word with the
       other's ratio.

Unit specifications
-------------------

.. include:: spec/units.rst

.. include:: spec/frontend.rst

.. include:: spec/tracking.rst

.. include:: spec/fft.rst

.. include:: spec/search.rst

.. include:: spec/backend.rst

.. include:: spec/stimulus.rst

.. include:: spec/weak_search.rst

.. include:: spec/measurement.rst

.. include:: spec/return_link.rst

.. include:: spec/upsets.rst

.. include:: spec/formal.rst
