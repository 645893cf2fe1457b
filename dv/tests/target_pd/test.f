+incdir+../../../rtl/include
../../../rtl/gb_ram_sp.v
../../../rtl/gb_ddc_freq.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_ddc.v
../../../rtl/gb_agc.v
../../../rtl/gb_trk_code.v
../../../rtl/gb_trk_chan.v
../../../rtl/gb_srch_corr.v
../../../rtl/gb_srch_chain.v
../../../rtl/gb_code_search.v
../../checkers/gb_ddc_chk.sv
../../checkers/gb_agc_chk.sv
../../checkers/gb_trk_chan_chk.sv
../../checkers/gb_code_search_chk.sv
../../model/gb_rx_stim.c
../../model/gb_rx_code.c
../../model/gb_target_dpi.c
tb_target_pd.sv
