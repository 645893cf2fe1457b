Design review
=============

The architecture was reviewed once before design work, by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan and reported the faults below, each with a case that fails. The plan was
fixed before any RTL was written. The last column names the test or run that
covers each finding.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Large build, channel 1 in weak search at SF 2,046 and channel 0 in
       FREQ_ACQ with no signal. Every FLL job holds all four FFT banks for about
       half a million cycles and channel 0 asks again at once, so no weak-search
       bit is ever stored. A weak job and an FLL request in the same cycle let the
       capture overwrite a stored bit.
     - High
     - A weak-search job is one bit's store and its transforms, asked for at a
       bit start and owning its buffer to the end. After any FLL job a waiting
       weak search gets one whole bit first. Skipped bits still count for the
       drift shift.
     - ``fft_arb``: both channels and a testbench weak-search requester
       asking in the same cycle and continuously, with the weak requester's
       stored bits read back unchanged after every FLL job. ``weak_arb``
       (both FLL requests and a weak bit start in one cycle, all three
       requesters continuous, accumulators against the model) and
       ``weak_search`` (an FLL job waiting at a bit start, skipped bits
       counted, accumulators against the model).
   * - DR-2
     - A weak channel (SF 30,690, chip SNR -30 dB) fades. The squaring FLL never
       locks at that level, so the channel stays in FREQ_ACQ and issues FFT jobs
       back to back.
     - High
     - FREQ_ACQ has an update limit, then goes to WEAK_SEARCH if enabled or to
       HOLDOFF with a status bit and an interrupt. Loss of lock returns to the
       path that last succeeded or to a selected one.
     - ``chan_seq`` (HOLDOFF from no signal, weak fallback timing out, loss
       of lock after a weak acquisition going back to the weak search) and
       ``top_seq_holdoff_small`` (noise from power-up reaches HOLDOFF with its
       interrupt and starts again).
   * - DR-3
     - Channel 0 is at sample 9,000 of a 16,384-sample capture when its soft
       reset stops the stream, so the grant never ends. Dropping the job instead
       lets the peak search write a stale Doppler word later. Viterbi, frame sync
       and loop contexts survive and splice old and new data.
     - High
     - Every shared unit takes an abort. It stops the channel's memory
       accesses, discards results in flight without writes, clears the
       channel's context, frees its partial frame (counted) and acknowledges.
       The channel leaves reset only after every acknowledgement.
     - Unit tests with aborts (``fft_arb``, ``freq_acq``, ``srch``, ``loop``,
       ``frame_sync``, ``vit_model``, ``chan_seq``), ``top_seq_srst_large``
       (soft reset of channel 1 in FREQ_ACQ, CODE_SEARCH, PULL_IN, TRACK and
       HOLDOFF while channel 0 tracks) and ``top_soft_reset_large`` (soft
       reset while frames flow, then clean reacquisition).
   * - DR-4
     - ``rst_n`` is asserted after an AW and 6 of its 16 W beats. After reset the
       first new beats complete the orphaned burst, later bursts shift and stale
       B responses are credited to new records.
     - High
     - The interface states that ``rst_n`` must also reset the AXI interconnect.
       The DMA has a stop request and an idle status to quiesce it first.
     - ``top_hard_reset_large`` (reset with a burst in flight and the AXI
       memory reset alongside, then an access in the first cycle),
       ``top_axi_small`` (stop and idle) and ``regs``.
   * - DR-5
     - The slaved receive channel fades and searches. Its NCO is slewed by a
       quarter chip every pass and by up to 511 chips at handoff, and the
       transmitted code jumps with it.
     - High
     - Slave only while the channel is in TRACK with code lock, freewheel
       otherwise, and re-align with a bounded rate offset. Measurement records
       say whether the return link was slaved.
     - ``top_tx_loss_small`` (loss of the uplink while slaved and
       reacquisition, code phase continuous, steering rate inside its bound,
       slaved flag in the records), ``tx_slave`` and ``top_tx_turnaround_small``.
   * - DR-6
     - With SF counted per information bit, SF 12 gives 6-chip coded symbols and
       a single-dwell Pd near 53 % at N = 32.
     - Medium
     - SF counts chips per channel symbol, and 256 kbps is the modulated symbol
       rate. The specification states both rates. The Viterbi decoder is still
       sized for 256 kbit/s decoded per channel.
     - ``top_track_sf12_small`` (400 hard decisions, one for each 12-chip
       symbol sent, with no error), ``symsync`` (boundaries at SF 12 against
       the model), ``top_chain_small`` (frames at SF 12 against the model)
       and ``tx_frames_sf12`` (the return link at SF 12 against its model).
   * - DR-7
     - The transform that holds the signal is the one most likely to take an
       extra block-floating-point step, so its power arrives 6 dB low in exactly
       its strongest bits.
     - Medium
     - Weak-search jobs use one fixed scaling schedule for every transform.
     - ``fft`` in fixed-schedule mode and ``fft_arb`` with weak-search jobs.
       ``weak_search`` compares every bin and accumulator cell with the model
       bit for bit.
   * - DR-8
     - At SF 30,690, slots of 1,918 chips leave the dump edge up to 6.25 % off,
       about 0.55 dB lost on symbols with a transition.
     - Medium
     - The histogram is repeated inside the winning slot until a slot is one
       chip.
     - ``symsync`` at SF 30,690 and 2,046 with the edge at a random chip,
       ``top_symsync_sf2046_small`` and ``top_symsync_sf30690_small``.
   * - DR-9
     - N = 32 needs 31 reads and 31 writes of the chain memory per 26-cycle chip,
       and N = 64 needs 63 of each. One entry per cycle cannot keep up.
     - High
     - Several entries move per cycle: the chain memory is a single-port RAM
       of 64 words holding six 21-bit entries each, written with bit masks,
       and within a row every entry is read before it is overwritten.
     - ``srch`` (time-shared against direct aggregate at every N, chips 26
       and 27 cycles apart), ``make formal``: ``srch_chain_n1`` to
       ``srch_chain_n64`` (every row update against the recursion over the
       memory map, with every entry read before it is overwritten, by
       k-induction at every N), ``srch_n1`` to ``srch_n32`` (segment sums
       against direct sums, k-induction), ``srch_n64`` (bounded at depth 32)
       and ``srch_square``. The specification of the formal proofs shows how
       they add up to the direct aggregate.
   * - DR-10
     - At N = 2, Z_1 reaches 7.4 M, over 22 bits, and an exact magnitude table
       for levels such as (1, 3) does not exist.
     - Low
     - Store a quarter of the squared magnitude, which is exact. The
       specification lists the rounded magnitude table, and widths follow the
       worst case.
     - ``srch`` with full-scale inputs at every N, and ``make formal``
       (``srch_square`` shows \|T\|²/4 exact in 23 bits for every segment
       sum up to the full scale of 3,840).
   * - DR-11
     - Single-dwell Pd is 0.959 at -18 dB and K = 4. Requiring both of two
       verification dwells gives 0.88, too low to pass 400 trials with
       confidence.
     - Medium
     - Acceptance defaults to 2 of 3 and K to 4. The model's noise scaling is
       written into the specification.
     - ``make target-pd``: 400 trials at -18 dB gave Pd 1.000 and a
       false-alarm rate of 2.45e-6 per cell, and the -19 dB margin run gave
       Pd 0.9925. ``target_pd`` runs a reduced form in every test run.
   * - DR-12
     - A commit of N or K during CODE_SEARCH takes effect at once, and the next
       256 chips mix two segment lengths in the chain.
     - Medium
     - The search latches N, K, theta and its verification settings at job
       start.
     - ``srch`` (N, K, theta and code start changed mid-pass) and ``regs``
       (shadow and commit).

Second review
-------------

A second reading of the plan, again with nothing run, raised the cases below.
Each has a directed test or a rule in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - A tracked signal fades and the channel returns to FREQ_ACQ. In noise
       the largest bin lies anywhere, so every FLL update moves the Doppler
       word by hundreds of kHz and nothing brings it back. After many
       attempts a returning signal lies outside the decimated band and is
       reacquired only by chance.
     - High
     - An FLL update is applied only when its peak is at least
       ``2^PEAK_LOG2`` times the mean bin power (64 at reset), so noise
       updates are rejected. Every attempt, in FREQ_ACQ and in WEAK_SEARCH,
       starts from a programmed centre word (``CH_DOP_CENTRE``), except the
       first one after a loss of lock in TRACK, which resumes from the word
       held at the loss.
     - ``top_fll_restart_small``, ``chan_seq``, ``freq_acq``.
   * - DR-14
     - The 140 MHz IF aliases spectrally inverted, so an FLL that settles
       on the alias gives a Doppler word of the opposite sign to the RF
       Doppler. Carrier aiding with that sign slows the code when it should
       speed it, and at 800 kHz the code slips 0.8 chip per code period.
     - High
     - The Doppler word keeps the sign of the alias, as the specification
       states, and the aiding term is subtracted, so positive RF Doppler
       speeds the code. The model builds its stimulus from the 140 MHz IF.
     - ``top_doppler_sign_small`` (±800 kHz through acquisition and
       tracking with the loop's own aiding).
   * - DR-15
     - With only the weak search on the FFT engine, the job of bit 0 still
       owns the memory for its transforms when bit 1 starts, so bit 1 is
       skipped, and so is every second bit.
     - Medium
     - The next bit is stored in the other half of the memory while the
       previous bit is transformed, unless an FLL job is waiting, and the
       memory is released after both halves.
     - ``weak_search`` (the search alone for Q bits, none skipped, and an
       FLL job waiting at a bit start) and ``weak_smoke``.
   * - DR-16
     - No register, state machine or memory is protected against upsets.
       One flipped code-tap bit makes every search fail, and the channel
       cycles between FREQ_ACQ and CODE_SEARCH until software rewrites it.
     - High
     - The state whose upset persists is listed in the specification with
       the protection intended for each class.
     - The upset protection of the specification, covered by the
       ``top_seu_*`` tests and the unit tests listed there.
   * - DR-17
     - With ``|T|²/4`` in the chain, the plan's normalized value
       ``R_N·L/(M·A²)`` is 0.25 for a perfect signal, below the threshold of
       0.3.
     - High
     - The magnitude table holds twice the magnitude, so the test
       ``R_N·2^(20+n) ≥ theta·A²`` equals ``4·R_N·L/(M·A²) ≥ theta``, and a
       perfect signal gives about 1.0 (0.889 for levels of 1 and 1, because
       the table rounds 2·√2 to 3).
     - ``srch_norm``.

Review of the later units and the upset protection
---------------------------------------------------

A third reading, of the plan for the weak-signal search, the measurement
latch, the return link and the upset protection, raised the cases below
before those units were written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18
     - Burst 5 of a 16-burst record has sent 6 of 16 W beats, with bursts 6
       to 8 accepted, when the DMA state register takes an illegal value.
       Going straight to idle leaves 58 beats and 4 B responses owed, so the
       interconnect hangs or stale responses move the next record's pointer.
     - High
     - The recovery drains first: owed beats go out with WSTRB zero and the
       right WLAST, every outstanding B is taken, and the rings with records
       in flight halt without moving their write pointers. The drain counters
       are voted copies, and the DMA is idle within 69 (S + 1) + 2 cycles of
       ``dma_illegal`` at a slave stall of S cycles.
     - ``top_seu_dma_drain_small`` and ``dma`` (the bound after each upset),
       ``make formal`` (``dma_drain``, the bound at S = 2 by k-induction).
   * - DR-19
     - A 64 KiB ring with its read pointer at 0x2000 and write pointer at
       0x6000. Bit 14 of the write pointer flips, so the ring looks empty and
       16 unread frames are overwritten without a drop count.
     - High
     - Write pointers, in-record burst addresses and the owed-beat and
       outstanding-burst counts are kept in three copies with the vote
       written back every cycle, and every burst is checked against its
       ring before AW.
     - ``top_seu_dma_tmr_large`` and ``dma``.
   * - DR-20
     - One upset in a return-link LFSR while it freewheels changes the
       transmitted Gold code until a reset, and a flip of bit 20 of the held
       rate moves the chip rate by 0.65 %.
     - High
     - Both return-link generators are reloaded at every transmit code
       epoch, and the held rate word is kept in three copies.
     - ``top_seu_tx_small`` and ``tx_hold_vote``.
   * - DR-21
     - SF 12 is committed while a weak-search acquisition tracks. After a
       fade the channel returns to WEAK_SEARCH, where one bit's transforms
       take about 90 bits, and a commit in a dwell mixes bin widths.
     - Medium
     - WEAK_SEARCH is entered only while the active SF is at least 2,046,
       otherwise the channel goes to FREQ_ACQ, and the search latches SF, P,
       Q and alpha at each dwell start.
     - ``chan_seq`` (every route at SF 2,045 and 2,046), ``top_weak_large``
       (routes below SF 2,046 at the top level) and ``weak_search`` (commits
       during dwells).
   * - DR-22
     - An early-late spacing of a quarter chip leaves the 32 weak-search
       hypotheses at gaps of 1/4 and 3/4 chip, and a spacing of one chip
       repeats 15 of them.
     - Medium
     - In WEAK_SEARCH the early grid sits exactly half a chip ahead of
       prompt, and the programmed spacing returns at PULL_IN.
     - ``rx_weak_grid`` (spacings 0, 5, 13 and 26) and ``top_weak_large``.

Review of the receive-chain fixes
---------------------------------

The changes to the commit rule, the slew of the tracking code generator, the
search's candidate, the loop's FLL scaling, power average and lock detectors,
and the node-sync window were read the same way, from the specification text
alone, after they were specified. The cases below came out of that reading.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-23
     - SF 12 at -18 dB chip SNR, handed over 156 Hz off. With the FLL term
       shifted by the dump length and an FLL gain of 0x640, the FLL noise of
       12-chip dumps moves the Doppler word by about 120 Hz rms per
       interval, and only 54 of 300 modelled pull-ins reach TRACK.
     - High
     - The FLL is off at reset. Pull-in at SF 12 rests on the PLL and a lock
       balance of 64 intervals, and software enables the FLL for strong
       signals and in the settings for weak signals.
     - ``top_chain_low_snr_small``, ``trk_pull_in_sf12`` and ``loop``.
   * - DR-24
     - LOCK_IN 15 with a 4-bit counter that must reach LOCK_IN + 1 never
       declares lock.
     - Medium
     - The lock counter has 6 bits and counts four intervals for each unit
       of LOCK_IN and LOCK_OUT, and the flip compares with greater or equal.
     - ``loop`` (largest counts and commits that lower the fields).
   * - DR-25
     - The first dump after activation spans every chip since the last one
       the loop used, about 15,000 after a search, and seeds the scaling
       power and the first interval's errors on its own.
     - Medium
     - The first dump after each activation is discarded.
     - ``loop`` and ``top_hard_reset_large``.
   * - DR-26
     - Software rewrites the whole configuration to repair upsets. Each
       write of RING_BASE or RING_SIZE initializes its ring, so the record in
       flight is dropped and software's read pointer goes stale.
     - High
     - A ring is initialized only by a write that changes its base or size,
       or while the ring is halted or fails its parity check.
     - ``top_scrub_large`` and ``top_seu_parity_small``.
   * - DR-27
     - The active CH_SF of a tracking channel is upset to 0. Symbol sync
       gives no boundary, so the repair commit, which waits for one, never
       applies.
     - Medium
     - Symbol sync clamps the SF to 12 .. 30,690.
     - ``top_seu_sf_small``.
   * - DR-28
     - A core fault within 352 cycles of a weak-search handoff. The channel
       searches again and the still pending slew lands inside the first
       dwell.
     - Low
     - An abort of the channel cancels a pending slew.
     - ``trk_chan``.
   * - DR-29
     - The handoff example of the tracking specification lands 13 chips
       short once slews take effect 352 cycles after the request.
     - Medium
     - The example includes the delay.
     - The fix is to the text. ``trk_chan`` checks that its directed
       slews take effect exactly 352 cycles after the request, against the
       model, and ``trk_pull_in_sf12`` runs handoffs that land with that
       delay. No test checks the example itself.
   * - DR-30
     - A commit in TRACK gives the restart pulse in the cycle in which the
       last symbol at the old rate arrives, and the back end did not say
       whether that symbol is kept.
     - Low
     - The decoder discards a symbol that arrives with the restart pulse,
       and the back-end specification says so.
     - ``vit_model`` (a symbol in the cycle of the commit pulse, on a locked
       channel and after a stream cut mid-pair, then streams compared with
       the model bit for bit).
   * - DR-31
     - An accept count of 0 and a scan without a crossing leave the handoff
       offset undefined.
     - Low
     - A pass without a crossing fails whatever the accept count.
     - ``srch`` (accept count 0 without a crossing).
   * - DR-32
     - The FLL discriminator is unambiguous only within a quarter of the
       dump rate, 750 Hz at 1,023-chip dumps, which equals the weak search's
       largest handoff error.
     - Medium
     - The settings for weak signals use 682-chip dumps, which move the edge
       to 1,125 Hz, above the weak search's largest handoff error of half a
       bin (750 Hz at P = 128), and the FLL term is held while the carrier
       detector is locked or has more passing than failing intervals.
     - ``trk_weak_lock`` (-40 dB from -750 Hz and -0.5 chip),
       ``make target-weak-track``, ``top_weak_large``.
   * - DR-33
     - The scaling power is seeded at the first interval after the channel
       becomes active, but neither the activation nor the abort list
       cleared it or armed the first interval again.
     - Low
     - Both lists now name the scaling power and the first interval.
     - ``loop`` (reactivations with POWER_AVG 3 and 7, and aborts in TRACK
       at POWER_AVG 3 and 7 after dumps about 350 times stronger than those
       that follow the abort, all compared with the model bit for bit).

Review of the complete receiver
-------------------------------

Once every unit ran at the top level, the landed RTL, the known issues and the
tests were read together. The cases below came out of that reading. Each fix
came with a test that failed on the tree before it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-34
     - SF 12 at -18 dB chip SNR. About 5 % of edge searches lock up to 6
       chips off, and symbol sync never searched again, so the channel
       tracked without frame lock and delivered nothing until software
       restarted it.
     - High
     - In TRACK without frame lock, symbol sync counts frame periods of
       16L + 64 symbols. After ``CH_FRAME.RESYNC`` periods (reset 8) it drops
       its edge and searches again, the decoder and frame sync restart with
       it, and ``CNT_RESYNC`` counts the event. Frame lock clears the count.
     - ``symsync``, ``symsync_snr`` (forced wrong edge at -18 dB),
       ``top_symsync_resync_small``, ``top_symsync_wrong_edge_small``
       (wrong lock of 3 or more chips at -18 dB, recovery, then frames
       checked against the model), ``make target-symsync``.
   * - DR-35
     - A weak-search bit is refused during an FLL job and the weak search is
       then aborted. It holds no job, so it sent no release, and a waiting
       FLL request waited up to 2^20 cycles for the arbiter's time-out.
     - High
     - The weak search releases in every stop cycle and the arbiter clears
       its waiting mark on that release. A waiting FLL request is granted two
       cycles after the abort, and the time-out is left for upsets only.
     - ``weak_arb`` (the two-cycle bound asserted), ``fft_arb``.
   * - DR-36
     - An illegal sequencer value while an abort's acknowledge is high, or
       while the handoff's own abort is raised, gave no new abort, so a
       pending slew moved the code NCO after the recovery.
     - Low
     - The illegal-state route always ends with an abort handshake that
       rises after the illegal value. One already running finishes first.
     - ``chan_seq`` (illegal values in four phases of a handoff abort).
   * - DR-37
     - Both channels requesting the FFT engine in the cycle of a measurement
       epoch could not be reached, because the channel enables were
       separate APB writes.
     - Medium
     - ``CH_ENABLE`` sets the enables of every channel in one write. The
       Collisions table gives the grant order and the record of that cycle.
     - ``top_meas_fft_large`` (both requests and the epoch in one cycle),
       ``regs``, ``top_regs_small``, ``top_regs_large``.
   * - DR-38
     - A flip of the measurement latch's sequence number, drop count or a
       queue slot pointer shifted a count, or repeated or skipped a record.
     - Medium
     - Three copies with a majority vote written back every cycle, kept in
       synthesis like the other voted registers.
     - ``meas_latch`` (300 single-copy flips against the model),
       ``top_seu_meas_small`` (60 flips at the top level with records
       flowing), ``make formal`` (``vote_meas``, k-induction).
   * - DR-39
     - The DMA read each frame slot twice, once for the CRC and once for the
       payload, so a slot upset between the reads (about 520 cycles for a
       1,024-byte frame) was written to memory unflagged.
     - Medium
     - One read per word. The CRC is formed on the payload read, and the
       record header is written last with the result in its status word.
     - ``dma`` (a bit flipped just after its word is read), ``dma_model``,
       ``top_seu_buf_err_small``, ``make formal`` (``dma_ring_order``, payload
       run then header run, bounded at depth 20).
   * - DR-40
     - A flip of the top bit of an empty decoder FIFO count read as a full
       FIFO and decoded four stale symbols.
     - Medium
     - Pointers one bit wider than the index, and the count must equal their
       distance. A mismatch raises the decoder's illegal-state bit.
     - ``viterbi`` (count and pointer flips).
   * - DR-41
     - A flip of frequency acquisition's state from XFORM to REPORT fitted
       the job counters and sent one Doppler update from stale results.
     - Medium
     - INTERP, UPDATE and REPORT need every bin returned, and REPORT needs a
       flag that only UPDATE sets. A flip raises the illegal-state bit and
       the unit returns to idle without an update.
     - ``freq_acq`` (XFORM to REPORT in a running transform).
   * - DR-42
     - The register block formed 34 parity checks a channel in parallel for
       a two-cycle flag, while upsets arrive a few times a day. The loop kept
       a spare dump word and one dump-scaling shift per dump.
     - Low
     - A scrub checks one channel word a cycle through the register read
       path, with a flag within 35 cycles (70 under the heaviest bus
       traffic). Ring words keep a check every cycle, because the DMA builds
       addresses from them. The loop scales every dump with one shifter.
     - ``regs``, ``top_seu_parity_small``, ``top_regs_small``,
       ``top_regs_large``, ``top_scrub_large``, ``loop``, ``make synth``.
   * - DR-43
     - The sample counter above 2^32, its wrap at 2^48 and the sequence
       number's wrap at 65,536 were never reached.
     - Low
     - None needed in the design.
     - ``top_meas_wrap_small`` (deposited counter copies and a 40-sample
       period).
   * - DR-44
     - The formal proof of the FFT arbiter without an environment assumption
       found that a weak search which asks again in the cycle after each of
       its releases wins the free engine every time, so a waiting FLL request
       can be held off without bound.
     - Low
     - A weak request in the cycle after the weak search's own release is
       refused while an FLL request that waited through the release is still
       live, and that request is granted two cycles after the release. At most
       four jobs then hold the engine ahead of an FLL grant. In operation the
       rule never acts, because at SF 2,046 and above a weak bit's transforms
       end about 36,200 cycles into a 54,600-cycle bit.
     - ``fft_arb`` (a weak search that asks in the cycle after each release
       while both channels wait), ``make formal`` (``fft_arb_bound``, PDR,
       without the assumption).
   * - DR-45
     - The first layout of the complete receiver missed the slow corner by
       0.19 ns in the large build, on paths from ``paddr`` through the
       register read mux, which the scrub borrows, and the scrub's parity
       tree into the parity status. The address never reaches the result,
       but static timing sees the path.
     - Medium
     - The scrub registers its sample and checks the parity one cycle
       later. A write or commit of the word in the sample cycle drops the
       sample, and one in the cycle after still wins.
     - ``regs`` (every word's flag cycle, and commits against the sample at
       gaps 0, 1 and 2, in both simulators), ``top_seu_parity_small``,
       ``make pnr``.
   * - DR-46
     - The first macro power grid of the layout left the array supply of the
       64-word macros unconnected, because their array straps are only 19 µm
       long and no Metal5 stripe crossed them.
     - High
     - Metal5 stripes at a 12.6 µm pitch, and the report check fails on any
       part of the grid that is cut off.
     - ``make pnr`` (the flow's power-grid check and ``pnr-check``).

Review of the laid-out design
-----------------------------

The laid-out design was read unit by unit against its synthesis figures and
the CI run times. The cases below came out of that reading.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-47
     - The macro power grid kept the core grid 2 µm away from each macro. The
       first Metal1 rail beside a macro is as close as 2 µm, so the pads of
       its vias reached into that halo, and the rail got no via up to the
       stripes along the whole macro (PDN-0257, one rail in each build).
     - Low
     - A 1 µm halo on the macro grid, and the report check fails on any
       PDN-0257 warning of the power-grid step.
     - ``make pnr-layout`` and ``make pnr-check`` of both builds.
   * - DR-48
     - Symbol sync took its edge decision in one cycle, a 16-way maximum and
       the slot offset, edge and window wraps in one path. The path missed
       the synthesis aim, and synthesis grew the unit to about 95,000 µm² a
       channel to speed it up.
     - Medium
     - The histogram is scanned one bin a cycle and the offsets and wraps
       follow, 20 cycles in all. A restart, hold or recovery clears a
       decision in progress. The unit is about 49,000 µm² a channel.
     - ``symsync`` (chips every 26 cycles against the model, and a chip every
       4 cycles against the timed model), the checker's decision-length
       assertions, ``make synth``.
   * - DR-49
     - At SF 12 and −18 dB chip SNR about 4 % of edge searches ended more
       than one chip off with 64 passes, and the recovery then waits
       0.51 s.
     - Medium
     - ``CH_SF.SYM_PASSES`` sets the passes of the one-chip level (64 to
       1,024), reset 128, which gives 0.19 % in the model.
     - ``make symsync-passes``, ``make target-symsync``, ``symsync``
       (random pass counts), ``top_symsync_passes_small``.
   * - DR-50
     - Frequency acquisition held about a dozen multipliers for products that
       come once every 16 cycles or once per transform.
     - Low
     - The capture products share one multiplier over the 16 cycles of a
       sample, and the fraction search and update share one more, bit for
       bit as before and 17 cycles longer per job.
     - ``freq_acq``, ``make target-fll``, ``make synth``.
   * - DR-51
     - The area ratio held only while synthesis shared the voted DMA burst
       address's next-state logic between its copies. In two runs it built
       that logic once per copy and the ratio reached 1.81 and 1.83.
     - High
     - Every voted register is a ``gb_vote_reg`` instance whose border
       synthesis keeps, so its copies load one next value by construction.
       ``make synth`` fails if the copies of a bit load different nets, if a
       keep pattern matches nothing, or if the ratio reaches 1.6.
     - ``make synth``, ``make pnr-equiv`` (copies in the routed netlists),
       ``vote_vote_reg`` in ``make formal``.
   * - DR-52
     - The DMA and AXI proof took 388 s of its 420 s limit in a loaded CI run,
       so a slower machine would fail CI on a time-out.
     - Medium
     - The proof is split: the AXI rules and the drain bound by k-induction,
       ring placement, record order and record accounting bounded at depth
       20, each well under half the limit.
     - ``make formal`` (``dma_axi``, ``dma_drain``, ``dma_ring_place``,
       ``dma_ring_order``, ``dma_record``).

Review of the coherent transponder mode
---------------------------------------

The plan for the coherent transponder mode was read once more, with only the
requirements and the plan, before the carrier unit was written. DR-53 to
DR-58 came out of that reading and were fixed in the plan. DR-59 was found
while the carrier's job sequence was specified.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-53
     - Holding at a Doppler word of 41,943,040 (800 kHz), software commits
       880/221 over 240/221. No job starts, so the quotient keeps the old
       ratio until the next word change or refresh and the downlink sits
       2.32 MHz off for up to 800 µs. A commit that lands mid-division gives
       a quotient of neither ratio.
     - High
     - The engine latches its operands at the start of each job. A commit is
       the first job in the order: it repays the pending error sum under the
       old ratio, divides under the new one, and the whole committed set
       takes effect in the cycle after its load.
     - ``tx_carrier`` (commits of every CCSDS ratio while holding, while
       following and mid-division, relation checked in every cycle on both
       sides of each effect cycle), ``top_coh_xband_large`` (coherence
       entered in TRACK without a phase jump, records that satisfy the ratio
       exactly), ``make formal`` (``tx_carrier_bounds``, PDR).
   * - DR-54
     - The carrier followed the live code-epoch channel selection. A switch
       from channel 0 to channel 1 at 800 kHz with 240/221 still applied
       runs the X-band Doppler at the S-band ratio, 71.1 kHz off, until the
       ratio commit.
     - Medium
     - The carrier has its own shadowed channel selection in
       ``TX_COH_CTRL``, applied by the same commit as the ratio, and the
       commit job divides the new channel's word.
     - ``top_coh_xband_large`` (switch to channel 0 at 240/221 by one
       commit), ``tx_carrier`` (a switch while the other channel loses
       lock).
   * - DR-55
     - After reset with C = 0, coherence off and N = 0, ``r + s >= N`` holds
       in every cycle, so the phase gains one LSB a sample and the DAC pair
       rotates. The release 1.0 output is lost.
     - Medium
     - A carry only when N is not 0. N = 0 forces the coherent terms to 0,
       lets the divided word follow the held word and clears the error sum,
       and sets ``TX_STATUS.COH_N_ZERO``. N resets to 221.
     - ``tx_carrier`` (N = 0, M = 0, the phase-0 pair after every reset),
       ``top_coh_small`` (phase-0 pair from reset), the release 1.0
       return-link tests unchanged (``tx_smoke``, ``tx_frames_sf12``,
       ``top_tx_turnaround_small``, ``top_tx_loss_small``).
   * - DR-56
     - Holding with the engine idle, bit 20 of the divided word flips. No
       word is written, so no job starts, the error sum gains 2^20 a sample,
       repayment runs back to back and the phase drifts by 79.6 kHz at
       880/221.
     - Medium
     - A job starts whenever the held word differs from the divided word,
       and the refresh divides the held word every 2^16 cycles. The divided
       word, the error sum and the engine state are in the upset table.
     - ``top_seu_carrier_large``, ``top_seu_carrier_small`` (each copy of
       the held word, the divided word, the error sum, the quotient and the
       remainder while holding and while following, and the job counter and
       kind), ``make formal`` (``tx_carrier_bounds``, PDR).
   * - DR-57
     - The constant word had no fraction. At 240/221, M/N times the IF term
       leaves 200/221 of an LSB, and rounding C leaves 1.8 mHz, 5.7 cycles of
       two-way phase over a ten-minute pass.
     - Low
     - ``TX_COH_CNUM``, a 12-bit numerator over N, which the engine folds
       into the remainder.
     - ``tx_carrier`` (C_NUM at 0, 1 and N - 1, relation exact over
       11.7 million cycles), ``top_regs_small`` (the phase steps by C plus
       158/221 a sample with the S-band words).
   * - DR-58
     - A TX soft reset with the error sum pending repays it after the
       release, so the phase does not restart at 0 and the DAC shows a
       rotated constellation with coherence off.
     - Low
     - The TX soft reset clears the phase, residue, quotient, remainder,
       divided and held words, error sum and any job in flight, and holds
       them clear while it lasts.
     - ``tx_carrier`` (soft reset mid-job, with the error sum pending and
       with a commit pending), ``top_coh_small`` (soft reset with frames on
       air while following).
   * - DR-59
     - With separate compare and repayment jobs and compares first, a
       Doppler word that changes more often than one job lasts (the loop
       writes it every 80 cycles with 3-chip dumps) starves the repayment,
       and the error sum grows until it wraps.
     - High
     - Every job divides the word and repays the error sum at once, so each
       job takes everything owed before it starts, and
       ``|S| < 108·(2^32 - 1)`` whatever the word does.
     - ``tx_carrier`` (a word that changes every cycle, and every 14 and 80
       cycles), the carrier checker's bound on S, ``make formal``
       (``tx_carrier_engine``, the bound on S by k-induction).

Review of the telecommand decoder
---------------------------------

The plan for the telecommand decoder was read once more, with only the
requirements and the plan, before the decoder was written. DR-60 to DR-64
came out of that reading and were fixed in the plan. The same reading found
that the tail sequence is rejected in both modes even with one bit in error,
that a 180 degree phase slip ends a CLTU, and that no 16-bit window across an
idle sequence and a start sequence comes within 3 bits of the start sequence
or its complement, which ``tc_model`` checks. DR-65 was found by a top-level
test.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-60
     - A 200-codeblock CLTU has piece 0 offered and 40 codeblocks in slot 1
       when the channel leaves TRACK. Under the abort rule of the shared
       units the 40 codeblocks vanish and no record carries the end. Under the
       end-cause rule, an abort just after piece 0 filled needs a new slot for
       its end record, and with both slots held by a stalled AXI slave the
       acknowledgement never comes, so the soft reset hangs.
     - High
     - Every end cause closes the open piece in the slot that the decoder
       already holds, with the last-piece flag and the cause. No slot is
       taken only to report an end, and an abort is acknowledged at once.
     - ``top_tc_resets_small`` (soft reset just after piece 0 of a
       200-codeblock CLTU is offered, AXI stalled, both slots held),
       ``top_tc_events_small`` (loss of signal with a piece open and the AXI
       stalled), ``tc_dec`` (ends aimed at 14 states of a channel and its
       job), ``tc_smoke``.
   * - DR-61
     - A 300-codeblock CLTU meets a ring with room for one record. Piece 0 is
       written, piece 1 is dropped by the frame rule, software frees space,
       and piece 2 arrives with the last flag and the tail cause, so memory
       holds a CLTU 1,022 octets short that looks whole.
     - Medium
     - The DMA never drops a telecommand piece for lack of ring room. The
       piece waits in its slot without holding up the other rings, and the
       no-free-slot rule abandons the CLTU.
     - ``top_tc_dual_large`` (ring 0 left full, a 300-codeblock CLTU
       abandoned with no middle piece lost while channel 1 delivers frames),
       ``tc_backend``, ``dma`` (directed hand-back cases).
   * - DR-62
     - A 146-codeblock CLTU is offered when its slot fills, so its end needs a
       second, empty record and is counted as abandoned when the other slot
       is busy. During a 2 ms AXI stall three minimal CLTUs are abandoned,
       each owed an end record that a two-state context cannot hold.
     - Medium
     - A full piece is offered only once the next codeblock's result is
       known. There is no end record of its own. An abandoned CLTU is shown
       by the abandon counter and the next record's CLTU sequence number.
     - ``top_tc_sf12_small`` (CLTUs of exactly 146 and of 147 codeblocks),
       ``top_tc_resets_small`` (three CLTUs abandoned in one long AXI stall,
       and the sequence-number jump), ``tc_dec``.
   * - DR-63
     - One upset of the derandomizer state in codeblock 2 of a 147-codeblock
       CLTU spoils about 1,000 octets, and the piece CRC, computed over the
       spoiled octets, passes the DMA check. A flip of a held bit after a
       serial syndrome is written unchecked, or miscorrected in SEC mode.
     - Medium
     - The syndrome is formed from the held bits at the end of the
       codeblock, and formed again while the octets are made, so a changed
       bit rejects the codeblock. The derandomizer state is in three voted
       copies. The piece CRC is computed from the octets as they are
       written.
     - ``top_seu_tc_small`` (one bit of each derandomizer copy in the job,
       voted away with the records equal to the model's; a held bit before
       the last bit of a codeblock, corrected as a channel error; a held bit
       in the job, rejected by the second syndrome), ``tc_smoke``, the
       ``tc_dec`` proof
   * - DR-64
     - 81.92 MHz / 255.75 kbit/s gives 320 cycles per bit per channel, so
       two channels at that rate leave 160 cycles per bit, not over 300.
       Both channels can give a bit in one cycle, and the end-of-codeblock
       work (table lookup, 56 derandomizer steps, seven octet writes to a
       single-port frame buffer that the DMA also reads) must fit.
     - Low
     - 160 cycles per bit are stated, each channel has a one-bit input
       register with an overflow assertion, and the end work is bounded at
       133 cycles, frame buffer waits included.
     - ``top_tc_dual_large`` (both channels at 255.75 kbit/s, codeblock
       ends in the same cycle, the DMA reading the frame buffer, longest
       wait 133 cycles, no overflow), ``tc_dec``, the decoder checker's
       budget and overflow assertions.
   * - DR-65
     - A loss of signal in mid-CLTU: the sequencer raises its abort in the
       cycle in which it leaves TRACK, and the abort had the highest
       priority, so every loss of lock was reported as ``ABORT`` and no
       record ever showed ``TRACK_LOSS``.
     - Low
     - The decoder takes the channel's soft reset bit, which alone gives
       ``ABORT`` ahead of the other causes. A fall of TRACK comes next, and
       an abort while the channel stays in TRACK after it.
     - ``top_tc_events_small``, ``top_tc_resets_small``, ``tc_dec`` and
       ``tc_smoke`` (an abort and a fall of TRACK in one cycle, with and
       without the soft reset).

Review of release 1.1
---------------------

Release 1.1 was read again after it was out, with its known issues and
results. The findings below were fixed after it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-66
     - The weak-search handoff slew made the tracking channel give a chip
       strobe 1 to 3 cycles after the previous one, while symbol sync and the
       correlators take one chip in 4 cycles at most. A chip in the cycle
       after a level's last chip also opened a stale pass of symbol sync's
       edge search.
     - Medium
     - Each grid's strobe is held until four cycles after that grid's last
       strobe, whatever the slew (front-end specification, "Chip spacing"),
       and symbol sync keeps a chip out of the edge search in the cycle a
       level ends.
     - ``trk_chan`` (every kind of slew, spacing checked), ``symsync``
       (chips four cycles apart and one in the cycle after each level's last
       chip), ``top_weak_track_large``, the spacing assertions at each
       consumer.
   * - DR-67
     - From a random four-state start, every poll after TRACK read unknown
       bits in ``IRQ_STATUS``, because the upset bit of the return-link
       carrier was left undriven on the tree of that run.
     - Medium
     - The bit is driven, and every readable word reads known from the hard
       reset on (interface document, "Interrupts").
     - ``top_weak_large`` (every register unknown at the start, every
       address read after reset and in TRACK), ``make target-weak-track``
   * - DR-68
     - A ``COMMIT`` of the carrier words in the load cycle of a commit job,
       and one behind a running job, were reached by no test, and the
       carrier checker was not bound in the carrier upset tests.
     - Low
     - No design change.
     - ``top_coh_commit_small`` (commit in the load cycle, and 1, 26 and 53
       cycles into a refresh job), ``top_seu_carrier_small`` and
       ``top_seu_carrier_large`` with the checker bound.

Review of the half dumps
------------------------

With dumps on symbol sync's boundaries, data that change sign in every
symbol (the acquisition sequence ahead of a CLTU) walked the code loop off
the correlation peak before symbol lock, and code lock was declared a chip
off. The mend closes the early and late sums at mid-symbol while symbol sync
has no lock. One pass, with the requirements and the plan only, covered the
mend before it was built, and the findings below were fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-69
     - A first plan added a half dump's early and late powers doubled, and
       those of the dump after it. That doubled the noise terms of the code
       test, so at SF 12 and -18 dB chip SNR it failed on average, and a
       symbol sync restart in TRACK (a commit, the recovery without frame
       lock) would drop code lock within 16 to 29 intervals.
     - High
     - Half dumps add their powers as they are, so the code test keeps the
       noise terms of whole dumps, and the code error of an interval that
       holds a half dump takes the carrier's shift. Before symbol lock the
       code test then passes up to about 0.37 chip from the peak.
     - ``loop`` (split intervals against the model), ``top_chain_small``
       and ``top_track_sf12_small`` (every loop update against the model),
       ``trk_rand_pull_in_sf12``.
   * - DR-70
     - The prompt was not split, so with the acquisition sequence at SF 12
       and symbol sync's count k chips from the transitions the prompt kept
       ``|12 - 2k|`` chips of amplitude and nothing at k = 6. The carrier
       then could not lock for k from 4 to 8, and the edge search, which
       waits for carrier lock, never started.
     - High
     - A dump after a half dump gives as its prompt the larger of its sum
       and the sum with the second half's sign flipped, which keeps at least
       6 chips at every k and all 12 at k = 0 and 6.
     - ``trk_chan`` (the flipped sum against the model),
       ``trk_alt_pull_in_sf12_neg``, ``_mid`` and ``_pos`` (every k).
   * - DR-71
     - A half dump and a dump could follow the same chip: a commit restarts
       symbol sync so that a boundary comes exactly half a symbol after the
       last dump, and the two requests come one cycle apart, so the loop
       loses the half dump.
     - Medium
     - The half dump is requested in the cycle in which the chip's symbol
       boundary would come, and a dump request in that cycle makes a whole
       dump instead.
     - ``trk_chan`` (boundaries and count dumps on the half chip, and a
       boundary joining a half dump that waits for its late chip).
   * - DR-72
     - A commit of SF 12 to 24 in PULL_IN after the half dump at chip 6 set
       the half count to 12, which the count then reached, so one dump had
       two half dumps.
     - Low
     - At most one half dump between two dumps, held by a flag.
     - ``trk_chan`` (SF changes after and before the half count).
   * - DR-73
     - A half dump discarded as the first dump after activation left the
       dump after it, whose chips come before the handoff slew, to be used.
     - Low
     - Dumps are discarded after activation up to and including the first
       whole dump.
     - ``loop`` (half dumps ahead of the first whole dump).
   * - DR-74
     - The loop's schedule figures left out half dumps.
     - Low
     - The half-dump job and the load are given in the tracking
       specification.
     - ``loop`` (half dumps on both channels).
