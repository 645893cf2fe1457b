gb_chan_seq_cov.sv
gb_code_search_cov.sv
gb_fft_cov.sv
gb_freq_acq_cov.sv
gb_dma_cov.sv
gb_meas_cov.sv
gb_frame_sync_cov.sv
gb_vit_input_cov.sv
gb_tx_cov.sv
gb_car_cov.sv
gb_weak_search_cov.sv
gb_upset_cov.sv
gb_tc_cov.sv
gb_half_dump_cov.sv
