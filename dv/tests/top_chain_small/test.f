-F ../../../rtl/gb_ttc_small.f
+incdir+../../../rtl/include
+incdir+../../tb
../../tb/gb_regs_pkg.sv
../../tb/gb_model_pkg.sv
../../tb/gb_apb_if.sv
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
../../tb/gb_apb_chk.sv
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
../../model/gb_loop_dpi.c
../../tb/gb_loop_ref.sv
tb_top_chain_small.sv
