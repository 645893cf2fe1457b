+incdir+../../../rtl/include
../../../rtl/gb_ddc_freq.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_ddc.v
../../checkers/gb_ddc_chk.sv
../../model/gb_rx_front.c
ddc_dpi.c
tb_ddc.sv
