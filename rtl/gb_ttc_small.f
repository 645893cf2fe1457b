+incdir+include
gb_ram_sp.v
gb_sync.v
gb_rst_sync.v
gb_regs.v
gb_regs_seu.v
gb_regs_ch.v
gb_regs_tx.v
gb_irq.v
gb_ddc_freq.v
gb_ddc.v
gb_agc.v
gb_trk_code.v
gb_trk_chan.v
gb_symsync.v
gb_loop_err.v
gb_loop_lock.v
gb_loop_mul.v
gb_loop.v
gb_chan_seq.v
gb_fft_twiddle.v
gb_fft_bfly.v
gb_fft_arb.v
gb_fft.v
gb_freq_acq.v
gb_srch_corr.v
gb_srch_chain.v
gb_code_search.v
gb_vit_input.v
gb_viterbi.v
gb_frame_sync.v
gb_fsy_slots.v
gb_tc_ctx.v
gb_tc_job.v
gb_tc_dec.v
gb_dma.v
gb_vote_reg.v
gb_dma_ring.v
gb_dma_fetch.v
gb_dma_queue.v
gb_dma_cut.v
gb_meas.v
gb_tx_code.v
gb_tx_mod.v
gb_tx_muldiv.v
gb_tx_carrier.v
gb_rx_chan.v
gb_ttc_core.v
gb_ttc_small.v
