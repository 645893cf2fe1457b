+incdir+../../../rtl/include
../../../rtl/gb_ddc_freq.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_ddc.v
../../../rtl/gb_agc.v
../../../rtl/gb_trk_code.v
../../../rtl/gb_trk_chan.v
../../../rtl/gb_symsync.v
../../../rtl/gb_chan_seq.v
../../../rtl/gb_rx_chan.v
../../checkers/gb_ddc_chk.sv
../../checkers/gb_agc_chk.sv
../../checkers/gb_trk_chan_chk.sv
../../checkers/gb_symsync_chk.sv
../../checkers/gb_chan_seq_chk.sv
tb_rx_weak_grid.sv
