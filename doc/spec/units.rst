Unit boundaries
===============

The core is split into the units below. Each unit is one module (larger
ones are split further into helper modules with the same prefix), and its
port list is fixed in its RTL file. A signal is named after the unit that
drives it, so ``trk_chip_valid`` is an output of ``gb_trk_chan`` wherever
it appears. A shared unit takes per-channel signals as flattened vectors,
with channel ``c`` in bits ``[c*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - module
     - instances
     - boundary
   * - ``gb_rx_chan``
     - per channel
     - wrapper of ``gb_ddc``, ``gb_agc``, ``gb_trk_chan``, ``gb_symsync`` and
       ``gb_chan_seq`` with the channel's register words and events
   * - ``gb_ddc``
     - per channel
     - takes the ADC samples, the owner's Doppler writes and the sequencer's
       Doppler sets, and gives the chip dumps of the early, prompt and late
       grids, the 5.12 Msps frequency path, the Doppler word and its phase
   * - ``gb_ddc_freq``
     - in ``gb_ddc``
     - CIC/8 and half-band/2 of the frequency path
   * - ``gb_agc``
     - per channel
     - turns the chip dumps into 4-bit early, prompt and late chip codes
   * - ``gb_trk_chan``
     - per channel
     - takes the chip codes and gives the chip strobes to the DDC, correlator
       dumps to the loop, despread chips to symbol sync, prompt chips and the
       local code to the search, and the current code phase
   * - ``gb_trk_code``
     - in ``gb_trk_chan``
     - code NCO, chip strobes, tracking and search code generators
   * - ``gb_symsync``
     - per channel
     - turns the despread chips into symbol boundaries and 3-bit soft symbols
   * - ``gb_chan_seq``
     - per channel
     - channel state, requests to the shared engines, slews, the abort
       handshake, the Doppler word owner and the Doppler set from
       ``reg_dop_centre`` on each acquisition entry
   * - ``gb_loop``
     - shared
     - turns the correlator dumps into the Doppler word, the code-rate
       offset and the lock states
   * - ``gb_fft``
     - shared
     - job arbiter, FFT memory and butterfly, with one client port for
       frequency acquisition and one for the weak-signal search
   * - ``gb_freq_acq``
     - shared
     - turns the 5.12 Msps streams and the FLL settings (including
       ``reg_fll_peak_log2``) into Doppler updates
   * - ``gb_code_search``
     - shared
     - takes the prompt chips and local code, and gives the slews between
       passes and the handoff code phase
   * - ``gb_weak_search``
     - shared, large build
     - takes the prompt and early chip codes and the local code, and gives
       the FFT jobs, sub-band Doppler words and the handoff code phase and
       Doppler word (ports below)
   * - ``gb_viterbi``
     - shared
     - decodes the soft symbols into bits
   * - ``gb_tc_dec``
     - shared
     - turns the channel bits of channels in telecommand mode into CLTU
       pieces in the frame buffer (telecommand specification)
   * - ``gb_frame_sync``
     - shared
     - turns decoded bits into checked frames in the frame buffer
   * - ``gb_dma``
     - shared
     - writes frames and measurement records over AXI4
   * - ``gb_meas``
     - shared
     - latches the phases and lock states of every channel and the return
       link into measurement records for the DMA (ports below)
   * - ``gb_tx_mod``
     - shared
     - takes the TX FIFO words and the slave channel's code phase, and gives
       the chip level and the return-link code phase (ports below)
   * - ``gb_tx_carrier``
     - shared
     - takes the chip level and every channel's Doppler word and lock
       state, and gives the DAC samples on a carrier that can follow a
       channel by M/N (ports in the return-link specification, "Carrier")
   * - ``gb_regs``, ``gb_irq``
     - shared
     - APB4 registers, shadowing and commit, counters, interrupt status
   * - ``gb_ram_sp``, ``gb_sync``, ``gb_rst_sync``
     - wrappers
     - single-port RAM, two-flop synchronizer, reset synchronizer

Abort handshake
---------------

``seq_abort[c]`` is a level from channel ``c``'s sequencer. A shared unit
that sees it stops the channel's memory accesses, throws away results in
flight for the channel without writing a Doppler word, status or count,
clears the channel's context and then raises its ``*_abort_ack[c]``. It
holds the acknowledgement until ``seq_abort[c]`` falls. The core ANDs the
acknowledgements of every shared unit into ``core_abort_ack[c]``, and the
sequencer releases the channel only after it.

Ports of the weak search, measurement latch and return link
-----------------------------------------------------------

The weak-signal search, the measurement latch and the return link have the
ports below, and the core wires them as listed. A signal that a unit takes
from one channel chosen by a register (the return link's slave channel) is
selected in the core.

``gb_weak_search`` (parameter ``NCH``, large build only):

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``reg_weak_cfg``
     - in
     - NCH*96
     - active ``CH_WEAK0``, ``CH_WEAK1``, ``CH_WEAK2`` of each channel
   * - ``reg_sf``
     - in
     - NCH*15
     - active spreading factor
   * - ``reg_aid_ratio``
     - in
     - NCH*16
     - ``CH_LOOP2.AID_RATIO``, code-to-carrier rate ratio for the drift shift
   * - ``reg_dop_centre``
     - in
     - NCH*32
     - Doppler centre word
   * - ``seq_weak_req``, ``seq_abort``
     - in
     - NCH
     - level while in WEAK_SEARCH, abort
   * - ``agc_prompt_valid``, ``agc_early_valid``
     - in
     - NCH
     - chip strobes of the prompt and early grids
   * - ``agc_prompt_i``, ``agc_prompt_q``, ``agc_early_i``, ``agc_early_q``
     - in
     - NCH*4
     - 4-bit chip codes of the two grids
   * - ``trk_code_valid``, ``trk_code_bit``
     - in
     - NCH
     - local code, shared with the N-segment search (never both at once)
   * - ``weak_code_req``
     - out
     - NCH
     - local code request
   * - ``weak_code_start``
     - out
     - 10
     - first chip of the local code
   * - ``weak_req``, ``weak_release``, ``weak_wr_valid``, ``weak_wr_addr``,
       ``weak_wr_data``, ``weak_start``, ``weak_log2n``, ``weak_base``,
       ``weak_scale_fixed``, ``weak_sched``, ``weak_rd_valid``,
       ``weak_rd_addr``
     - out
     -
     - FFT client port, as in ``gb_fft``
   * - ``fft_weak_grant``, ``fft_wr_ready``, ``fft_done``,
       ``fft_exponent``, ``fft_rd_ready``, ``fft_rd_data_valid``,
       ``fft_rd_data``
     - in
     -
     - FFT responses
   * - ``weak_grant``, ``weak_done``
     - out
     - NCH
     - serving the channel, with a one-cycle pulse when its search ends
   * - ``weak_found``, ``weak_target_chip``, ``weak_target_frac``,
       ``weak_dop_word``
     - out
     - 1, 10, 8, 32
     - with ``weak_done``: found, and the handoff code phase and Doppler word
   * - ``weak_dop_set_valid``, ``weak_dop_set_word``
     - out
     - NCH, 32
     - Doppler word of the next sub-band, written while the channel is in
       WEAK_SEARCH (owner ``GB_DOP_OWN_WEAK``)
   * - ``weak_stat``
     - out
     - NCH*128
     - ``CH_WEAK_RESULT``, ``CH_WEAK_PEAK``, ``CH_WEAK_MEAN`` and
       ``CH_WEAK_SPREAD``, word 0 in the low bits
   * - ``weak_illegal``, ``weak_fault``
     - out
     - 1, NCH
     - upset check, see below
   * - ``weak_abort_ack``
     - out
     - NCH
     - abort acknowledgement

``gb_rx_chan`` also has the outputs ``agc_prompt_valid``, ``agc_early_valid``,
``agc_prompt_i/q``, ``agc_early_i/q``, ``trk_code_chip`` (10),
``trk_code_frac`` (32), ``seq_srst`` (the channel is in soft reset) and
``seq_illegal`` (its sequencer held an illegal state), and
the inputs ``weak_grant``, ``weak_done``, ``weak_found``,
``weak_target_chip``, ``weak_target_frac``, ``weak_dop_word``,
``weak_dop_set_valid``, ``weak_dop_set_word``, ``reg_ch_weak_en`` (the build
has the weak search) and ``core_fault`` (a shared unit lost the channel's
job to an upset).

``gb_meas`` (parameter ``NCH``):

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``reg_meas_ctrl``
     - in
     - 2
     - periodic and external trigger enables
   * - ``reg_meas_period``
     - in
     - 32
     - epoch period in samples
   * - ``reg_meas_trig``
     - in
     - 1
     - register trigger, one-cycle pulse
   * - ``core_meas_trig``
     - in
     - 1
     - external pulse after the synchronizer, a level
   * - ``trk_code_epoch``, ``trk_code_chip``, ``trk_code_frac``
     - in
     - NCH*32, NCH*10, NCH*32
     - code phase of every channel
   * - ``ddc_dop_phase``, ``ddc_doppler_fcw``
     - in
     - NCH*64, NCH*32
     - Doppler phase and Doppler word of every channel
   * - ``seq_state``, ``seq_srst``
     - in
     - NCH*3, NCH
     - sequencer state, channel in soft reset
   * - ``loop_code_lock``, ``loop_carr_lock``, ``fsy_lock``
     - in
     - NCH
     - lock states
   * - ``tx_code_chip``, ``tx_code_frac``, ``tx_code_epoch``, ``tx_slaved``
     - in
     - 10, 32, 32, 1
     - return-link code phase and whether it is slaved
   * - ``car_phase``, ``car_src_word``, ``car_residue``
     - in
     - 32, 32, 12
     - return-link carrier phase, followed Doppler word and residue
   * - ``car_follow``, ``car_pending``
     - in
     - 1, 1
     - carrier follows its channel, carrier error sum not 0
   * - ``reg_coh_en``, ``reg_coh_ch``
     - in
     - 1, 1
     - active ``TX_COH_CTRL.EN`` and ``CH`` (``CH`` is recorded as 0 with
       one channel)
   * - ``meas_rec_valid``, ``meas_rec_data``
     - out
     - 1, 608
     - record payload to the DMA, held until ``dma_meas_ready``
   * - ``dma_meas_ready``
     - in
     - 1
     - record taken
   * - ``meas_snapshot``
     - out
     - 608
     - last record latched, for ``MEAS_SNAP0`` to ``MEAS_SNAP18``
   * - ``meas_seq``, ``meas_drop_count``
     - out
     - 16, 32
     - ``MEAS_SEQ`` and ``MEAS_DROP_CNT``
   * - ``meas_evt_record``, ``meas_evt_drop``
     - out
     - 1
     - record latched, trigger dropped with the queue full
   * - ``meas_illegal``
     - out
     - 1
     - upset check

``gb_tx_mod``:

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``reg_tx_ctrl``
     - in
     - 5
     - ``TX_CTRL`` (COMMIT reads 0 here)
   * - ``reg_tx_sf``, ``reg_tx_frame_len``
     - in
     - 15, 11
     - active ``TX_SF`` and ``TX_FRAME``
   * - ``reg_tx_code_taps``, ``reg_tx_code_init``
     - in
     - 32, 32
     - Gold code taps and initial states
   * - ``reg_code_fcw``
     - in
     - 32
     - nominal code rate word
   * - ``reg_tx_wr_valid``, ``reg_tx_wr_data``
     - in
     - 1, 32
     - TX FIFO write from APB, only when ``tx_wr_ready`` is high
   * - ``tx_wr_ready``
     - out
     - 1
     - a write would be taken (not full, not in reset)
   * - ``trk_code_chip``, ``trk_code_frac``, ``trk_code_epoch``
     - in
     - 10, 32, 32
     - code phase of the slave channel
   * - ``loop_code_offset``
     - in
     - 32
     - code-rate offset of the slave channel
   * - ``seq_track``, ``loop_code_lock``
     - in
     - 1, 1
     - slave channel in TRACK, and its code lock
   * - ``tx_frame_boundary``
     - out
     - 1
     - one-cycle pulse where a commit of ``TX_SF`` and ``TX_FRAME`` may apply
   * - ``tx_status``
     - out
     - 32
     - ``TX_STATUS`` without COMMIT_PENDING
   * - ``tx_evt_frame``, ``tx_evt_idle``, ``tx_evt_slot_free``
     - out
     - 1
     - data frame sent, idle frame sent, a slot freed
   * - ``tx_chip_on``, ``tx_chip_neg``
     - out
     - 1, 1
     - chip level for the carrier unit, which forms the DAC samples
   * - ``tx_code_chip``, ``tx_code_frac``, ``tx_code_epoch``, ``tx_slaved``
     - out
     - 10, 32, 32, 1
     - return-link code phase for the measurement and ``TX_CODE_PHASE``
   * - ``tx_illegal``
     - out
     - 1
     - upset check

Upset check ports
-----------------

Every unit with a checked state register has an output ``<prefix>_illegal``,
a one-cycle pulse in the cycle it finds an illegal value and forces the state
back to idle. A shared unit that serves channels also has
``<prefix>_fault[c]``, a one-cycle pulse for each channel whose job it was
holding (every channel if it cannot tell). The core ORs the faults of a
channel into ``core_fault[c]``, and the channel's sequencer then aborts and
reacquires as after a loss of lock. ``gb_regs`` takes the pulses as
``core_illegal`` (one bit a unit, in ``SEU_ILLEGAL`` order) and
``dma_evt_buf_err``.
