+incdir+../../../rtl/include
../../../rtl/gb_ram_sp.v
../../../rtl/gb_fft_twiddle.v
../../../rtl/gb_fft_bfly.v
../../../rtl/gb_fft_arb.v
../../../rtl/gb_fft.v
../../checkers/gb_fft_chk.sv
../../checkers/gb_fft_arb_order_chk.sv
arb_vec.c
../../model/gb_rx_fft.c
../../model/gb_rx_stim.c
../../model/gb_rx_code.c
tb_fft_arb.sv
