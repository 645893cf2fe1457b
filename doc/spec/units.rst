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
     - ADC sample in, Doppler writes from the owner and sets from the
       sequencer in; chip dumps of the early, prompt and late grids, the
       5.12 Msps frequency path, the Doppler word and the Doppler phase out
   * - ``gb_ddc_freq``
     - in ``gb_ddc``
     - CIC/8 and half-band/2 of the frequency path
   * - ``gb_agc``
     - per channel
     - chip dumps in; 4-bit early, prompt and late chip codes out
   * - ``gb_trk_chan``
     - per channel
     - chip codes in; chip strobes to the DDC, correlator dumps to the loop,
       despread chips to symbol sync, prompt chips and the local code to the
       search, current code phase out
   * - ``gb_trk_code``
     - in ``gb_trk_chan``
     - code NCO, chip strobes, tracking and search code generators
   * - ``gb_symsync``
     - per channel
     - despread chips in; symbol boundary and 3-bit soft symbols out
   * - ``gb_chan_seq``
     - per channel
     - channel state, requests to the shared engines, slews, the abort
       handshake, the Doppler word owner and the Doppler set from
       ``reg_dop_centre`` on each acquisition entry
   * - ``gb_loop``
     - shared
     - correlator dumps in; Doppler word, code-rate offset and lock states
       out
   * - ``gb_fft``
     - shared
     - job arbiter, FFT memory and butterfly; one client port for frequency
       acquisition and one for the weak-signal search
   * - ``gb_freq_acq``
     - shared
     - 5.12 Msps streams and the FLL settings, including
       ``reg_fll_peak_log2``, in; Doppler updates out
   * - ``gb_code_search``
     - shared
     - prompt chips and local code in; slews between passes and the handoff
       code phase out
   * - ``gb_weak_search``
     - shared, large build
     - not built yet; ports below
   * - ``gb_viterbi``
     - shared
     - soft symbols in; decoded bits out
   * - ``gb_frame_sync``
     - shared
     - decoded bits in; checked frames in the frame buffer out
   * - ``gb_dma``
     - shared
     - frames and measurement records in; AXI4 writes out
   * - ``gb_meas``
     - shared
     - not built yet; ports below
   * - ``gb_tx_mod``
     - shared
     - not built yet; ports below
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

Units that land later
---------------------

The weak-signal search, the measurement latch and the return link are not
built yet. Their ports are fixed here so that the units around them do not
change when they arrive. Until then the core ties their inputs to the other
units to zero, the weak search acknowledges every abort at once, and the DAC
outputs are zero.

``gb_weak_search`` (parameter ``NCH``):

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
     - NCH*64
     - per channel: partial sums per bit, bits per dwell, CFAR factor,
       sub-band and hypothesis block
   * - ``reg_sf``
     - in
     - NCH*15
     - spreading factor, for the bit length
   * - ``seq_weak_req``, ``seq_abort``
     - in
     - NCH
     - request while in WEAK_SEARCH, abort
   * - ``agc_prompt_valid``, ``agc_early_valid``
     - in
     - NCH
     - chip strobes of the two grids
   * - ``agc_prompt_i/q``, ``agc_early_i/q``
     - in
     - NCH*4
     - chip codes of the prompt and early grids (half-chip hypotheses)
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
   * - ``weak_req``, ``weak_release``, ``weak_wr_*``, ``weak_start``,
       ``weak_log2n``, ``weak_base``, ``weak_scale_fixed``, ``weak_sched``,
       ``weak_rd_*``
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
     - serving, finished
   * - ``weak_found``, ``weak_target_chip``, ``weak_target_frac``,
       ``weak_dop_word``
     - out
     - 1, 10, 8, 32
     - handoff of code phase and Doppler word
   * - ``weak_abort_ack``
     - out
     - NCH
     - abort acknowledgement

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
   * - ``reg_meas_cfg``
     - in
     - 64
     - epoch period, trigger enables
   * - ``reg_meas_trig``
     - in
     - 1
     - register trigger pulse
   * - ``core_meas_trig``
     - in
     - 1
     - external pulse after the synchronizer
   * - ``trk_code_epoch``, ``trk_code_chip``, ``trk_code_frac``
     - in
     - NCH*32, NCH*10, NCH*32
     - code phase of every channel
   * - ``ddc_dop_phase``
     - in
     - NCH*64
     - Doppler phase of every channel
   * - ``seq_state``, ``loop_code_lock``, ``loop_carr_lock``
     - in
     - NCH*3, NCH, NCH
     - channel and lock state
   * - ``tx_code_chip``, ``tx_code_frac``, ``tx_slaved``
     - in
     - 10, 32, 1
     - return-link code phase and whether it is slaved
   * - ``meas_rec_valid``, ``meas_rec_data``
     - out
     - 1, 256
     - record to the DMA, held until ``dma_meas_ready``
   * - ``dma_meas_ready``
     - in
     - 1
     - record taken
   * - ``meas_snapshot``
     - out
     - 256
     - last record with its sequence number, for APB reads
   * - ``meas_evt_record``, ``meas_evt_drop``
     - out
     - 1
     - record latched, trigger dropped with the queue full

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
   * - ``reg_tx_cfg``
     - in
     - 64
     - enable, slave channel, code taps and initial states, frame length
   * - ``reg_tx_wr_valid``, ``reg_tx_wr_data``
     - in
     - 1, 32
     - TX frame FIFO write from APB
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
     - 1
     - slave channel in TRACK with code lock
   * - ``tx_fifo_level``
     - out
     - 12
     - words in the TX FIFO
   * - ``dac_i``, ``dac_q``
     - out
     - 12
     - return-link samples
   * - ``tx_code_chip``, ``tx_code_frac``, ``tx_slaved``
     - out
     - 10, 32, 1
     - return-link code phase for the measurement
