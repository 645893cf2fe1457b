+incdir+../../../rtl/include
../../../rtl/gb_ram_sp.v
../../../rtl/gb_ddc_freq.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_ddc.v
../../../rtl/gb_fft_twiddle.v
../../../rtl/gb_fft_bfly.v
../../../rtl/gb_fft_arb.v
../../../rtl/gb_fft.v
../../../rtl/gb_freq_acq.v
../../checkers/gb_ddc_chk.sv
../../checkers/gb_fft_chk.sv
../../checkers/gb_freq_acq_chk.sv
../../model/gb_rx_stim.c
../../model/gb_rx_code.c
../../model/gb_target_dpi.c
tb_target_fll.sv
