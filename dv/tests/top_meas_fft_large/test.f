-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
+incdir+../../tb
+define+GB_LARGE
+incdir+../top_track_sf12_small
+incdir+../top_meas_rate_small
+incdir+../tx_frames_sf12
../../tb/gb_regs_pkg.sv
../../tb/gb_model_pkg.sv
../../tb/gb_apb_if.sv
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
../../tb/gb_apb_chk.sv
../top_track_sf12_small/gb_trk_probe.sv
../../checkers/gb_chan_seq_chk.sv
../../checkers/gb_symsync_chk.sv
../../checkers/gb_loop_chk.sv
../../checkers/gb_trk_chan_chk.sv
../../checkers/gb_meas_chk.sv
../../checkers/gb_tx_mod_chk.sv
../../model/gb_rx_code.c
../../model/gb_rx_dpi.c
../../model/gb_rx_fft.c
../../model/gb_rx_front.c
../../model/gb_rx_srch.c
../../model/gb_rx_stim.c
../../model/gb_model_back.c
../../model/gb_back_dpi.c
../../model/gb_back_vit.c
../../model/gb_back_fsy.c
../../model/gb_back_dma.c
../../model/gb_back_sym.c
../../model/gb_back_loop.c
../../model/gb_trk_dpi.c
../../model/gb_meas_model.c
../../model/gb_meas_dpi.c
../../model/gb_tx_model.c
../../model/gb_tx_rx.c
../../model/gb_tx_dpi.c
../meas_latch/gb_meas_ref_probe.sv
../tx_frames_sf12/gb_tx_ref_probe.sv
../top_meas_rate_small/gb_meas_tx_top_pkg.sv
../top_meas_rate_small/gb_meas_tx_binds.sv
gb_fft_grant_probe.sv
tb_top_meas_fft_large.sv
