+incdir+../../../rtl/include
+incdir+.
+incdir+../../tb
../../../rtl/gb_ddc_freq.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_ddc.v
../../../rtl/gb_agc.v
../../../rtl/gb_trk_code.v
../../../rtl/gb_trk_chan.v
../../../rtl/gb_symsync.v
../../../rtl/gb_chan_seq.v
../../../rtl/gb_rx_chan.v
../../../rtl/gb_loop_err.v
../../../rtl/gb_loop_lock.v
../../../rtl/gb_loop_mul.v
../../../rtl/gb_loop.v
../../tb/gb_regs_pkg.sv
../../checkers/gb_ddc_chk.sv
../../checkers/gb_agc_chk.sv
../../checkers/gb_trk_chan_chk.sv
../../checkers/gb_symsync_chk.sv
../../checkers/gb_chan_seq_chk.sv
../../checkers/gb_loop_chk.sv
../../model/gb_rx_code.c
../../model/gb_rx_dpi.c
../../model/gb_rx_fft.c
../../model/gb_rx_front.c
../../model/gb_rx_srch.c
../../model/gb_rx_stim.c
tb_trk_alt_pull_in_sf12_neg.sv
