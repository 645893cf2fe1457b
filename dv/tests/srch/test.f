+incdir+../../../rtl/include
-F ../../../rtl/gb_ttc_large.f
../../model/gb_rx_dpi.c
../../model/gb_rx_srch.c
../../model/gb_rx_fft.c
../../model/gb_rx_stim.c
../../model/gb_rx_code.c
../../checkers/gb_srch_corr_chk.sv
../../checkers/gb_srch_chain_chk.sv
tb_srch.sv
