+incdir+../../../rtl/include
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
tb_weak_smoke.sv
