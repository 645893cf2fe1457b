+incdir+../../tb
../../tb/gb_model_pkg.sv
../../tb/gb_tc_model_pkg.sv
../../tb/gb_tc_stim_pkg.sv
../../model/gb_rx_code.c
../../model/gb_rx_dpi.c
../../model/gb_rx_fft.c
../../model/gb_rx_front.c
../../model/gb_rx_srch.c
../../model/gb_rx_stim.c
../../model/gb_tc_model.c
../../model/gb_tc_cycle.c
../../model/gb_tc_selftest.c
../../model/gb_tc_dpi.c
../../model/gb_tc_stim.c
tb_tc_model.sv
