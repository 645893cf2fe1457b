-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
+incdir+../../model
../../model/gb_model_back.c
../../model/gb_back_vit.c
../../model/gb_back_fsy.c
../../model/gb_back_dma.c
../../model/gb_back_dpi.c
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
tb_dma_model.sv
