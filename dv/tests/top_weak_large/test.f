-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
+incdir+../../tb
+incdir+../weak_search
+incdir+.
+define+GB_LARGE
../../tb/gb_regs_pkg.sv
../../tb/gb_model_pkg.sv
../../tb/gb_apb_if.sv
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
../../tb/gb_apb_chk.sv
../../checkers/gb_fft_chk.sv
../../checkers/gb_weak_search_chk.sv
../../checkers/gb_weak_job_chk.sv
../../checkers/gb_weak_pmf_chk.sv
../../checkers/gb_weak_chan_chk.sv
../../checkers/gb_chan_seq_chk.sv
../weak_search/gb_weak_tb_pkg.sv
../weak_search/gb_weak_mon.sv
../weak_search/gb_weak_acc_mon.sv
gb_weak_bind.sv
gb_weak_route_chk.sv
../../model/gb_rx_code.c
../../model/gb_rx_dpi.c
../../model/gb_rx_fft.c
../../model/gb_rx_front.c
../../model/gb_rx_srch.c
../../model/gb_rx_stim.c
../../model/gb_model_back.c
../../model/gb_back_dpi.c
../../model/gb_back_vit.c
../../model/gb_back_fsy.c
../../model/gb_back_dma.c
../../model/gb_back_sym.c
../../model/gb_back_loop.c
../../model/gb_weak_search.c
../../model/gb_weak_stim.c
../../model/gb_weak_dpi.c
tb_top_weak_large.sv
