+incdir+../../../rtl/include
../../../rtl/gb_agc.v
../../checkers/gb_agc_chk.sv
../../model/gb_rx_front.c
agc_dpi.c
tb_agc.sv
