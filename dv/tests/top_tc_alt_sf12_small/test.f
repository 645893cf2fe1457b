-F ../../../rtl/gb_ttc_small.f
+incdir+../../../rtl/include
+incdir+../../tb
+incdir+../top_track_sf12_small
../../tb/gb_regs_pkg.sv
../../tb/gb_model_pkg.sv
../../tb/gb_tc_model_pkg.sv
../../tb/gb_tc_stim_pkg.sv
../../tb/gb_apb_if.sv
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
../../tb/gb_apb_chk.sv
../top_track_sf12_small/gb_trk_probe.sv
../../checkers/gb_chan_seq_chk.sv
../../checkers/gb_symsync_chk.sv
../../checkers/gb_loop_chk.sv
../../checkers/gb_trk_chan_chk.sv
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
../../model/gb_tc_model.c
../../model/gb_tc_cycle.c
../../model/gb_tc_selftest.c
../../model/gb_tc_dpi.c
../../model/gb_tc_stim.c
tb_top_tc_alt_sf12_small.sv
