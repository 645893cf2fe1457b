+incdir+../../../rtl/include
../../../rtl/gb_ram_sp.v
../../../rtl/gb_code_search.v
../../model/gb_rx_dpi.c
../../model/gb_rx_srch.c
../../model/gb_rx_fft.c
../../model/gb_rx_stim.c
../../model/gb_rx_code.c
tb_srch.sv
