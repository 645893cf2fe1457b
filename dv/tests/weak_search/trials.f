+incdir+../../../rtl/include
+incdir+.
../../../rtl/gb_ram_sp.v
../../../rtl/gb_fft_twiddle.v
../../../rtl/gb_fft_bfly.v
../../../rtl/gb_fft_arb.v
../../../rtl/gb_fft.v
../../../rtl/gb_weak_pmf.v
../../../rtl/gb_weak_acc.v
../../../rtl/gb_weak_job.v
../../../rtl/gb_weak_serial.v
../../../rtl/gb_weak_chan.v
../../../rtl/gb_weak_search.v
../../checkers/gb_fft_chk.sv
../../checkers/gb_weak_search_chk.sv
../../checkers/gb_weak_job_chk.sv
../../checkers/gb_weak_pmf_chk.sv
../../checkers/gb_weak_chan_chk.sv
../../model/gb_rx_code.c
../../model/gb_rx_dpi.c
../../model/gb_rx_fft.c
../../model/gb_rx_srch.c
../../model/gb_rx_stim.c
../../model/gb_weak_search.c
../../model/gb_weak_stim.c
../../model/gb_weak_dpi.c
gb_weak_tb_pkg.sv
gb_weak_acc_mon.sv
gb_weak_mon.sv
tb_weak_trials.sv
