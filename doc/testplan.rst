Test plan
=========

The design is verified at two levels. Each of the harder units has a
testbench of its own, which drives the unit's ports, compares its outputs
with the C reference model over DPI and runs the unit's bound checker. The
top-level tests drive the pins of one build (ADC samples, APB, the AXI
memory and the measurement pin) and check frames in memory, records,
registers and the DAC stream against the model. Expected values come from
the model or from the stimulus, never from the design. Every test runs in
the simulator with assertions on (``make test``), and the tests listed in
``dv/coverage/tests.txt`` also run in Verilator for coverage
(``make coverage``), so that a race in a testbench shows as a difference
between the two simulators.

Coverage
--------

``make coverage`` builds each listed test with line, branch and
covergroup coverage and the assertions on, runs it on the seed of its folder
and merges the data of every passing run. The report counts only points in
``rtl/`` and sums each point over every instance, test and build, so the two
builds are measured together. It requires 90 % of the RTL's lines and 90 %
of its branches. A test that fails to build, a run that fails or writes no
data, a missing cover point and a cover bin that is neither hit nor listed
all fail the target.

Code that cannot be reached by design is left out by an entry of
``dv/coverage/exclusions.txt``: the file, the kind of point (``line`` or
``branch``), a pattern that matches exactly one line of the present file,
and the reason. The pattern moves with the code, and an entry whose pattern
matches no line or several lines fails the report, as does an entry that
leaves out no point. The same file lists each cover bin that cannot be hit,
with its reason (kind ``cover``). Code that a test could reach is never
excluded.

The set holds 15 top-level tests (10 of the small build and 5 of the large
one) and 20 unit tests, chosen so that the top-level runs reach the upset
classes, the return-link commits, the measurement triggers and the
telecommand decoder, and the unit tests reach the units that the top-level
runs exercise poorly. Every test is its own testbench top, so each is built
once.

On this tree ``make coverage`` measured 3,802 of 3,854 RTL lines (98.65 %)
and 1,809 of 1,860 branches (97.26 %) over both builds, with four lines
excluded, and hit 189 of 189 cover bins in 65 cover points. It took 1,395 s
with eight jobs (35 runs) in a CI run on a machine loaded by other jobs. The
tests are built by run length, the longest at a higher optimization level and
the shortest at none.

The cover points are covergroups in ``dv/coverage``, bound to the units like
the checkers and sampled on the clock while the unit is out of reset.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Covergroup
     - Bound to
     - Bins
   * - ``cg_seq``
     - ``gb_chan_seq``
     - every sequencer state, every transition of the state table of the
       tracking specification (the two reacquisition rows take either target
       state) and the three abort handshake states
   * - ``cg_srch``, ``cg_srch_n``
     - ``gb_code_search``
     - the search states and phases, and N = 1, 2, 4, 8, 16, 32 and 64 as a
       job leaves LOAD
   * - ``cg_fqa``
     - ``gb_freq_acq``
     - every frequency acquisition state
   * - ``cg_fft_size``, ``cg_fft_meet``
     - ``gb_fft``
     - the FLL client at 16,384 points and the weak search at 128 points, and
       each pair of requesters (channel 0 and 1 FLL, each FLL with the weak
       search) high in one cycle
   * - ``cg_meas``
     - ``gb_meas``
     - the periodic, external and register triggers, the full queue and a
       dropped record
   * - ``cg_dma``, ``cg_dma_ring``
     - ``gb_dma``
     - the record states, and each ring crossed with a record that reaches
       the end of the ring (wrap) and one refused for room (full)
   * - ``cg_vit_soft``
     - ``gb_vit_input``
     - each soft symbol value 0 to 7
   * - ``cg_fsy_state``, ``cg_fsy_frame``, ``cg_fsy_polarity``
     - ``gb_frame_sync``
     - the context states and their moves, each frame status (good, CRC fail,
       header fail, no slot, lock lost, failed and not delivered) and both
       ASM polarities at lock
   * - ``cg_tx_state``, ``cg_tx_commit``
     - ``gb_tx_mod``, ``gb_regs_tx``
     - the return-link frame states and moves, and commits of TX_SF and
       TX_FRAME applied at once or after the frame in progress
   * - ``cg_weak``, ``cg_weak_acc``
     - ``gb_weak_search``, ``gb_weak_acc``
     - every weak search and accumulator state
   * - ``cg_upset_parity``, ``cg_upset_buffer``, ``cg_upset_range``,
       ``cg_upset_vote``
     - ``gb_regs_seu``, ``gb_dma_ring``, ``gb_vote_reg``
     - the upset classes of the upset specification: a parity error in each
       word group, a frame buffer CRC error, a ring halted by its range check,
       and a voted register outvoting one copy
   * - ``cg_upset_illegal``
     - each unit with a legal-value check
     - an illegal state caught by the sequencer, FFT engine, frequency
       acquisition, search, weak search, loop, decoder, frame sync, DMA,
       measurement latch, return link and return-link carrier
   * - ``cg_car_job``, ``cg_car_commit``, ``cg_car_follow``, ``cg_car_mode``,
       ``cg_car_drain``
     - ``gb_tx_carrier``
     - each job kind (commit, compare, repayment, refresh), a commit arriving
       during each other kind, the moves between following and holding,
       N = 0 in force, and a repayment while the residue drains after a
       commit that lowered N
   * - ``cg_tc_end``, ``cg_tc_accept``, ``cg_tc_start``, ``cg_tc_piece``,
       ``cg_tc_job``
     - ``gb_tc_dec``
     - each of the seven end causes of a CLTU, a codeblock accepted in TED
       mode, in SEC mode and corrected, a start sequence of each polarity
       found exact and with one error, an abandon, an empty CLTU, a full
       piece offered by the next accept, and in the job: the last bits of
       both channels' codeblocks waiting in one cycle, a write wait, an abort
       of the job's channel, a job dropped by an end while the other
       channel has a bit ready, and channel 0 ending with a bit in its input
       register while channel 1's bit is taken
   * - ``cg_trk_half``, ``cg_loop_half``
     - ``gb_trk_chan``, ``gb_loop``
     - a half dump, ``sym_lock`` rising between a half dump and its dump, a
       half dump discarded as the first dump after activation, a whole dump
       discarded after half dumps, an interval end in an interval marked by
       a half dump, a channel that leaves PULL_IN or TRACK with its interval
       marked, and a dump whose prompt is the sum F with the second half
       flipped

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Feature
     - Tests
     - Cover points
   * - DDC and AGC
     - ``ddc``, ``agc``, ``rx_phase``, every top-level test
     -
   * - Shared FFT engine and its arbitration
     - ``fft``, ``fft_smoke``, ``fft_arb``, ``weak_arb``, ``freq_acq``,
       ``top_meas_fft_large``, ``top_chain_large``
     - ``cg_fft_size``, ``cg_fft_meet``
   * - Frequency acquisition
     - ``freq_acq``, ``target_fll``, ``top_fll_restart_small``,
       ``top_doppler_sign_small``, ``top_seq_holdoff_small``
     - ``cg_fqa``
   * - N-segment code search
     - ``srch``, ``srch_norm``, ``srch_smoke``, ``target_pd``,
       ``top_srch_n64_small``
     - ``cg_srch``, ``cg_srch_n``
   * - Weak-signal search (large build)
     - ``weak_search``, ``weak_smoke``, ``weak_arb``, ``rx_weak_grid``,
       ``top_weak_large``
     - ``cg_weak``, ``cg_weak_acc``, ``cg_fft_meet``
   * - Tracking loops, lock detectors and the sequencer
     - ``trk_chan``, ``trk_srst``, ``loop``, ``chan_seq``,
       ``trk_pull_in_sf12``, ``trk_pull_in_sf2046``,
       ``trk_pull_in_sf2046_weak``, ``top_track_sf12_small``,
       ``top_track_sf30690_large``, ``top_los_relock_small``,
       ``top_los_reacq_small``, ``top_seq_srst_large``,
       ``top_track_stall_small``
     - ``cg_seq``, ``cg_trk_half``, ``cg_loop_half``
   * - Code pull-in with a data transition in every symbol (alternating
       data, before symbol lock)
     - ``trk_alt_pull_in_sf12_neg``, ``trk_alt_pull_in_sf12_mid``,
       ``trk_alt_pull_in_sf12_pos`` (SF 12, handoffs from -1/2 to +1/2
       chip in eighths, the transition at each of the 12 chips, LOCK_IN
       15 and 0), ``trk_alt_pull_in_sf60``, ``trk_rand_pull_in_sf12``
       (random data at the same bounds), ``top_tc_alt_sf12_small`` (an
       acquisition sequence in telecommand mode from the search to TRACK
       and ``CH_CODE_PHASE``)
     - ``cg_trk_half`` (``cp_flip``), ``cg_loop_half``
   * - Symbol sync and despreading
     - ``symsync``, ``symsync_snr``, ``top_symsync_sf2046_small``,
       ``top_symsync_sf30690_small``, ``top_symsync_passes_small``
     - ``cg_vit_soft``
   * - Viterbi decoder
     - ``viterbi``, ``vit_model``, every top-level chain test
     - ``cg_vit_soft``
   * - Frame sync and AOS check
     - ``frame_sync``, ``fsy_model``, ``top_chain_small``,
       ``top_chain_large``
     - ``cg_fsy_state``, ``cg_fsy_frame``, ``cg_fsy_polarity``
   * - Telecommand decoder: start sequence search, TED and SEC decoding,
       derandomizer, octets and CRC, pieces and offers, end causes and
       counters
     - ``tc_dec`` (against the cycle model in every cycle, both channels,
       ends aimed at every state of a channel and its job, slot
       back-pressure, write waits, a hard reset), ``tc_smoke`` (hand-made
       CLTUs and injected illegal states), ``tc_model`` (the model against
       the telecommand specification's example), ``tc_backend``
     - ``cg_tc_end``, ``cg_tc_accept``, ``cg_tc_start``, ``cg_tc_piece``,
       ``cg_tc_job``
   * - Slots shared with the telecommand decoder, piece offers in slot
       order, the decoder's frame buffer writes
     - ``tc_backend``, the ``frame_sync`` proof of ``make formal`` with a
       decoder model
     -
   * - DMA and rings
     - ``dma``, ``dma_model``, ``top_axi_small``, ``top_chain_large``,
       ``top_hard_reset_large``
     - ``cg_dma``, ``cg_dma_ring``
   * - Telecommand records: header mark, piece CRC check, wait for ring
       room
     - ``dma`` (directed cases, including the telecommand specification's
       example piece), ``tc_backend``
     -
   * - Return-link modulator and turnaround
     - ``tx_smoke``, ``tx_frames_sf12``, ``tx_frames_sf2046``,
       ``tx_frames_sf30690``, ``tx_slave``, ``top_tx_turnaround_small``,
       ``top_tx_loss_small``
     - ``cg_tx_state``, ``cg_tx_commit``
   * - Return-link carrier and coherent turnaround
     - ``tx_carrier`` (against the model in every cycle),
       ``tx_carrier_smoke``, ``top_coh_xband_large`` (X band at 880/749
       against the uplink carrier, entry in TRACK, hold, reacquisition,
       switch to channel 0 at 240/221, ratio of the records),
       ``top_coh_small`` (S band at 240/221 across both resets),
       ``top_coh_commit_small`` (commit timing at the pins),
       ``top_seu_carrier_small``, ``top_seu_carrier_large``
     - ``cg_car_job``, ``cg_car_commit``, ``cg_car_follow``, ``cg_car_mode``,
       ``cg_car_drain``
   * - Weak-signal pull-in and tracking (large build)
     - ``trk_weak_lock`` (-40 dB from -750 Hz and -0.5 chip),
       ``top_weak_track_large`` (-40 dB from weak search to frames in
       memory), ``make target-weak-track``
     -
   * - Measurement latch, with the carrier words 16 to 18 and the 84-byte
       record
     - ``meas_latch``, ``meas_smoke``, ``top_meas_trig_large``,
       ``top_meas_rate_small``, ``top_meas_fft_large``,
       ``top_meas_wrap_small``, ``top_tx_loss_small``, ``dma``,
       ``dma_model``
     - ``cg_meas``
   * - Registers, shadowing, commits and interrupts
     - ``regs``, ``top_regs_small``, ``top_regs_large``, ``top_apb_small``,
       ``top_rate_switch_small``, ``top_commit_sf_small``,
       ``top_commit_track_small``, ``top_scrub_large``; the carrier words,
       ``COH_PENDING``, refused writes, status bits, ``TX_CARR_PHASE``,
       ``MEAS_SNAP16`` to 18 and parity words 8 to 15 of group 4 in ``regs``,
       ``top_regs_small`` and ``top_regs_large``
     - ``cg_tx_commit``
   * - Resets: each reset alone, in mid-traffic, and an access in the first
       cycle after it ends
     - ``top_apb_small``, ``top_hard_reset_large``, ``top_soft_reset_large``,
       ``top_seq_srst_large``, ``trk_srst``, ``top_meas_trig_large``,
       ``top_srst_first_small``, ``top_tx_loss_small``, ``tx_frames_sf12``,
       ``top_random_init_small`` (random start state), ``top_coh_small`` and
       ``tx_carrier`` (the carrier across ``TX_CTRL.SRST`` and ``rst_n``); the
       Resets section of the interface names the test of each case
     - ``cg_seq`` (``disable_to_idle``)
   * - Upset protection
     - ``top_seu_parity_small``, ``top_seu_vote_small``,
       ``top_seu_dma_tmr_large``, ``top_seu_dma_drain_small``,
       ``top_seu_buf_err_small``, ``top_seu_seq_large``,
       ``top_seu_units_large``, ``top_seu_sf_small``, ``top_seu_tx_small``,
       ``top_seu_fft_large``, ``tx_hold_vote``, ``rx_upset``,
       ``top_seu_carrier_small``, ``top_seu_carrier_large``,
       ``top_seu_tc_small`` (the decoder's context state, each derandomizer
       copy, a held codeblock bit before ``b63`` and during the job, and a
       piece in its slot)
     - ``cg_upset_parity``, ``cg_upset_illegal``, ``cg_upset_buffer``,
       ``cg_upset_range``, ``cg_upset_vote``

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Invariant
     - Tests
   * - The time-shared correlator's aggregate equals the direct N-segment sum
       bit for bit
     - ``srch`` (every N, compared with the model's direct sums), and the
       bound checker of the search in every test that contains it
   * - FFT outputs stay within the stated bound of double precision
     - ``fft``, ``fft_smoke`` and the NumPy check run by ``make test``
   * - Code and carrier phase advance without gaps across rate switches and
       reacquisition
     - ``top_rate_switch_small``, ``top_commit_sf_small``,
       ``top_meas_rate_small``, ``top_los_reacq_small``, ``rx_phase``
   * - The carrier phase follows the followed Doppler phase by exactly M/N:
       ``N·P + r + σ·M·S - σ·M·ΣD_src - (N·C + K)·t`` is constant while the
       ratio holds
     - ``tx_carrier`` (in every cycle, on the model's unbounded phase and
       modulo ``N·2^32`` on the design's values), ``top_coh_xband_large``
       (the ratio between records), the carrier's bound checker,
       ``make formal`` (``tx_carrier_engine``: the engine's quotient,
       remainder and error-sum invariants)
   * - Every frame that passes its CRC reaches memory once, in order
     - every top-level chain test through the scoreboard of the
       top-level environment, with each gap explained by a drop counter;
       ``dma_model`` and ``fsy_model`` at unit level
   * - Every accepted telecommand codeblock reaches memory at most once and
       in order, and exactly once unless a counter says so
       (``CNT_TC_ABANDON`` counts the codeblock of an abandoned CLTU)
     - the ``tc_dec`` proof of ``make formal`` (every accepted codeblock is
       in an offered piece, in the open piece or is the codeblock of an
       abandon, it joins its piece only when its first word is written, and
       the pieces of a CLTU are offered in order, each slot once), the
       ``frame_sync`` proof (pieces go to the DMA in the order offered, at
       most once, also when the DMA hands one back), and the decoder's bound
       checker ``gb_tc_dec_chk`` (``a_block_accounting``,
       ``a_slot_accounting``, ``a_offer_counts``, ``a_commit_writes``) in
       ``tc_dec``, ``tc_smoke`` and ``tc_backend``. The DMA proofs leave
       telecommand pieces out, so the last step into memory rests on
       ``tc_backend``, which reads every record of each ring in order
       against the CLTUs it sent, and on the directed cases of ``dma``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Corner case
     - Tests
     - Cover points
   * - A transition every 12 chips at the worst m0
     - ``symsync``, ``srch``, ``top_chain_small``
     -
   * - Doppler on a half-bin boundary and at ±800 kHz
     - ``freq_acq``, ``top_doppler_sign_small``
     - ``cg_fqa``
   * - Code Doppler slipping a sample within a dwell
     - ``srch``, ``srch_smoke``
     - ``cg_srch``
   * - Both channels requesting the FFT in the cycle of a measurement epoch
     - ``top_meas_fft_large``, ``fft_arb``, ``weak_arb``
     - ``cg_fft_meet``, ``cg_meas``
   * - Loss of signal mid-frame, then reacquisition at another rate
     - ``top_los_reacq_small``, ``top_los_relock_small``
     - ``cg_seq`` (``track_reacquire``), ``cg_fsy_frame``
       (``cp_drop_lock``)
   * - Carrier commits while holding, while following and with S pending, a
       commit that lowers N below r, N = 0, N = 1, M = 0, M = N = 4,095,
       Doppler steps to ±2^31, and a job started in the cycle of the refresh
       counter's wrap
     - ``tx_carrier``
     - ``cg_car_commit``, ``cg_car_mode``, ``cg_car_drain``
   * - Full queues: the measurement queue and a ring without room
     - ``meas_smoke``, ``top_meas_trig_large``, ``dma``
     - ``cg_meas`` (``cp_queue_full``), ``cg_dma_ring`` (``full``)
   * - Telecommand start sequences with one bit in error at tolerance 1, the
       inverted sequence, back-to-back CLTUs without idle bits, and an end
       over the first bit of a start sequence
     - ``tc_dec``, ``tc_smoke``
     - ``cg_tc_start``
   * - Telecommand CLTUs of 145 to 148, 292, 293 and 300 codeblocks, a tail
       with one bit in error, and a codeblock with two errors in SEC mode
     - ``tc_dec``
     - ``cg_tc_piece`` (``cp_full_offer``), ``cg_tc_end``
   * - A telecommand codeblock that finds no free slot, with and without a
       full piece to offer
     - ``tc_dec`` (one piece kept back by the DMA), ``tc_backend``
     - ``cg_tc_piece`` (``cp_abandon``)
   * - Half dumps without symbol lock at SF 12, 13, 2,046 and 30,690 with
       ``DUMP_LEN`` 0, 4, 6, 7, 8, 11 and at least SF, ``reg_sf`` outside
       12 .. 30,690, ``sym_lock`` changing mid-symbol, ``reg_sf`` changing
       mid-symbol before and after the half count (12 to 24 after the half
       dump at chip 6 gives no second one), and at the loop: half dumps
       first after activation up to the first whole dump, a half dump
       before activation and before an abort, a half dump and its dump one
       to three cycles apart on both channels, intervals of one dump with
       half dumps between, and marked and unmarked intervals back to back
       with code errors worked out by hand
     - ``trk_chan``, ``loop``, and ``top_chain_small`` and
       ``top_track_sf12_small``, which compare every loop update with the
       model through ``dv/tb/gb_loop_ref.sv``
     - ``cg_trk_half``, ``cg_loop_half``
   * - The prompt of a dump after a half dump, with data turning at the half,
       inside the first and the second half and not at all, a tie of P and F
       (P taken), and F saturated in a dump of 570,000 chips
     - ``trk_chan``
     - ``cg_trk_half`` (``cp_flip``)

Collisions
----------

Each case of the two Collisions tables of the interface is covered as below.
A case that no test forces says so and is listed in ``dv/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Tests
   * - Both channels request the FFT engine in one cycle
     - ``fft_arb``, ``weak_arb``, ``top_meas_fft_large``
   * - Both channels request the code search
     - ``srch`` (both requests in one cycle, each job aborted as it starts)
   * - A measurement trigger and an FFT request in one cycle, and an epoch
       in the cycle of both FFT requests
     - ``top_meas_fft_large``
   * - A commit while a search runs
     - ``srch`` (a commit during the pass)
   * - A W1C write and an event on one interrupt bit, and on one
       ``SEU_ILLEGAL`` bit
     - ``regs``
   * - A counter read and a counter event, and a write to a read-only word
     - ``regs``
   * - A ``CH_ENABLE`` write that starts both channels
     - ``regs``, ``top_meas_fft_large``
   * - A shadow write or a ``COMMIT`` write in the cycle of a commit copy
     - ``regs``
   * - A ``TX_FIFO_DATA`` write with the FIFO full or the return link in
       reset
     - ``top_tx_turnaround_small`` (full), ``top_srst_first_small`` (reset),
       ``tx_frames_sf12`` (unit)
   * - An upset of a register word and a write of it in one cycle
     - ``regs`` (``IF_FCW`` and ``RING_RPTR`` of ring 0)
   * - Both channels request the weak search
     - ``weak_search`` (both requests in one cycle)
   * - Dumps of both channels in one cycle
     - ``loop`` (80-cycle spacing with no skew)
   * - Symbols of both channels in one cycle
     - ``vit_model``
   * - A symbol in the cycle of the restart pulse
     - ``vit_model`` (on a locked channel and after a stream cut mid-pair)
   * - A frame sync write and a DMA read of the frame buffer
     - ``frame_sync``, through the bound checker's assertion that no read is
       acknowledged in a write cycle; the meeting itself is not counted
   * - A slot freed in the cycle of a frame start
     - none
   * - A frame sync write, a decoder write and a DMA read of the frame
       buffer
     - ``tc_backend`` meets decoder writes with DMA reads, through the bound
       checker's assertions on the port order; no test runs frame sync
       writes beside decoder writes
   * - A slot freed in the cycle in which a telecommand codeblock needs it
     - the ``frame_sync`` proof, whose decoder model may take a slot in the
       cycle of its return, and ``tc_dec``, whose stand-in for frame sync
       frees slots in the check cycles that need them; no simulation forces
       the meeting with frame sync itself
   * - A commit, an abort, a soft reset, a loss of TRACK or of symbol lock
       in each state of a telecommand channel and its job, the decision,
       check and commit cycles included
     - ``tc_dec`` (ends aimed at each state, against the cycle model)
   * - ``seq_abort`` rising in the cycle in which ``seq_track`` falls, with
       and without ``reg_srst``
     - ``tc_dec`` (aimed at each state, and it fails unless both meetings
       close a piece), ``tc_smoke``, ``top_tc_events_small`` (loss of
       signal in mid-CLTU), ``top_tc_resets_small`` (soft reset in mid-CLTU)
   * - A telecommand codeblock's last bit waiting in the first cycle of an
       abort
     - ``tc_dec``
   * - Last bits of both channels' codeblocks waiting in one cycle, and one
       channel ending while the other's job runs
     - ``tc_dec`` (both channels sending the same CLTUs in the same cycles,
       and aimed ends), ``tc_backend`` (last bits waiting together)
   * - A bit of the other channel waiting in the cycle in which an end drops
       a telecommand job, and channel 0 ending with a bit waiting while
       channel 1 has one
     - ``tc_dec``, against the cycle model, which takes no bit in the cycle
       of the drop and none from a channel with an end cause
   * - Telecommand offers of both channels in one cycle
     - the ``tc_dec`` proof, whose inputs are free; neither ``tc_dec`` nor
       ``tc_backend`` brings the two offers into one cycle
   * - A telecommand piece waiting for ring room beside other traffic
     - ``dma`` (frames of the other channel and measurement records pass
       the piece), ``tc_backend`` (a CLTU abandoned while the piece
       waits), the ``frame_sync`` proof (hand-backs at any take)
   * - Complete frames of both channels waiting for the DMA
     - none at unit level; ``top_chain_large`` runs both channels but does
       not force the meeting
   * - A frame and a measurement record waiting for the DMA
     - ``dma``, ``dma_model`` offer both; the alternation is not asserted
   * - A ``RING_RPTR`` write and the room check of the DMA
     - none, the outcome is not specified
   * - A ring initialization with a record of the ring in flight
     - ``dma``
   * - Three kinds of trigger in one detect cycle
     - ``top_meas_trig_large``
   * - A trigger with the measurement queue full
     - ``top_meas_trig_large`` (a period of one sample for 400 cycles),
       ``meas_latch``, ``meas_smoke``
   * - A TX FIFO write and a modulator read in one cycle
     - ``tx_frames_sf12`` and the other return-link tests through the bound
       checker, and the ``tx_fifo`` proof of ``make formal``; no test forces
       the meeting
   * - A TX FIFO write that completes a frame in the cycle of the frame
       decision
     - none
   * - A write or commit of a channel word against the scrub's sample
     - ``regs`` (commits at gaps 0, 1 and 2 from the sample)
   * - A channel's abort and the FFT decision or grant
     - ``fft_arb`` (aborts of the owner and of a channel without a job); no
       abort falls in a decision or grant cycle
   * - A channel's abort and the start of a code search job
     - ``srch`` (an abort in the first grant cycle of each channel, and
       requests held with the abort high)
   * - A channel's abort and a weak-search bit start
     - ``weak_arb``, ``weak_search``
   * - A channel's abort with a loop dump waiting
     - ``loop``
   * - A channel's abort and a frame in progress
     - ``frame_sync``, ``top_soft_reset_large``, ``top_srst_first_small``
   * - A measurement trigger during a channel soft reset
     - ``top_meas_trig_large``
   * - A write to a ``TX_COH_*`` word while ``COH_PENDING`` is set
     - ``regs``, ``top_regs_small``, ``top_coh_small``,
       ``top_coh_commit_small`` (in the load cycle of a commit job)
   * - A ``COMMIT`` write in the load cycle of a carrier commit job, and a
       ``COMMIT`` behind a running job
     - ``top_coh_commit_small`` (the load cycle of a commit job, and 1, 26
       and 53 cycles into the refresh job after a TX soft reset),
       ``tx_carrier`` (behind compare and repayment jobs)
   * - A Doppler word change in the start cycle of a carrier commit job, and
       a TX soft reset in the cycle of a word change or mid-job
     - ``tx_carrier`` (word changes in every cycle around commits, soft
       resets mid-job); the start cycle itself is not singled out
   * - A carrier commit that changes the channel while the selected channel
       loses lock
     - ``tx_carrier``, ``top_coh_xband_large`` (switch to channel 0)

Targets
-------

The detection and frequency lock targets are measured by ``make target-pd``
and ``make target-fll``, and a reduced form of each (``target_pd``,
``target_fll``) runs in ``make test``. The area ratio is measured by
``make synth`` and the search's multipliers by ``make srch-mults``. These
runs are long or need synthesis, so they are not part of the coverage set.

Design review findings
----------------------

Each finding of the design review is covered as below.

.. list-table::
   :header-rows: 1
   :widths: 10 56 34

   * - Finding
     - Tests
     - Cover points
   * - DR-1
     - ``fft_arb``, ``weak_arb``, ``weak_search``
     - ``cg_fft_meet``
   * - DR-2
     - ``chan_seq``, ``top_seq_holdoff_small``
     - ``cg_seq`` (``freq_acq_holdoff``, ``freq_acq_weak_search``)
   * - DR-3
     - ``fft_arb``, ``freq_acq``, ``srch``, ``loop``, ``frame_sync``,
       ``vit_model``, ``chan_seq``, ``top_seq_srst_large``,
       ``top_soft_reset_large``
     - ``cg_seq`` (``cp_handshake``)
   * - DR-4
     - ``top_hard_reset_large``, ``top_axi_small``, ``regs``
     - ``cg_dma``
   * - DR-5
     - ``top_tx_loss_small``, ``top_tx_turnaround_small``, ``tx_slave``
     - ``cg_tx_state``
   * - DR-6
     - ``top_track_sf12_small``, ``symsync``, ``top_chain_small``,
       ``tx_frames_sf12``
     -
   * - DR-7
     - ``fft``, ``fft_arb``, ``weak_search``
     - ``cg_fft_size``
   * - DR-8
     - ``symsync``, ``top_symsync_sf2046_small``,
       ``top_symsync_sf30690_small``
     -
   * - DR-9
     - ``srch``
     - ``cg_srch_n``
   * - DR-10
     - ``srch``
     - ``cg_srch_n``
   * - DR-11
     - ``target_pd`` and ``make target-pd``
     -
   * - DR-12
     - ``srch``, ``regs``
     - ``cg_srch``
   * - DR-13
     - ``top_fll_restart_small``, ``chan_seq``, ``freq_acq``
     - ``cg_fqa``
   * - DR-14
     - ``top_doppler_sign_small``
     -
   * - DR-15
     - ``weak_search``, ``weak_smoke``
     - ``cg_weak``
   * - DR-16
     - the ``top_seu_*`` tests and the unit upset tests listed under
       Features
     - ``cg_upset_parity``, ``cg_upset_illegal``, ``cg_upset_buffer``,
       ``cg_upset_range``, ``cg_upset_vote``
   * - DR-17
     - ``srch_norm``
     - ``cg_srch``
   * - DR-18
     - ``top_seu_dma_drain_small``, ``dma``
     - ``cg_dma`` (``drain``), ``cg_upset_illegal`` (``dma``)
   * - DR-19
     - ``top_seu_dma_tmr_large``, ``dma``
     - ``cg_upset_vote``, ``cg_upset_range``
   * - DR-20
     - ``top_seu_tx_small``, ``tx_hold_vote``
     - ``cg_upset_illegal`` (``tx``)
   * - DR-21
     - ``chan_seq``, ``top_weak_large``, ``weak_search``
     - ``cg_seq`` (``holdoff_weak_search``, ``code_search_weak_search``)
   * - DR-22
     - ``rx_weak_grid``, ``top_weak_large``
     -
   * - DR-23
     - ``top_chain_low_snr_small``, ``trk_pull_in_sf12``, ``loop``
     - ``cg_seq`` (``pull_in_track``)
   * - DR-24
     - ``loop``
     -
   * - DR-25
     - ``loop``, ``top_hard_reset_large``
     -
   * - DR-26
     - ``top_scrub_large``, ``top_seu_parity_small``
     - ``cg_upset_parity`` (``rings``)
   * - DR-27
     - ``top_seu_sf_small``
     -
   * - DR-28
     - ``trk_chan``
     -
   * - DR-29
     - ``trk_chan`` (the 352-cycle slew delay), ``trk_pull_in_sf12``; the
       fix is to the text
     -
   * - DR-30
     - ``vit_model``
     -
   * - DR-31
     - ``srch``
     - ``cg_srch``
   * - DR-32
     - ``top_weak_large``
     - ``cg_seq`` (``weak_search_pull_in``)
   * - DR-33
     - ``loop``
     -
