-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
+incdir+../../model
../../model/gb_model_back.c
../../model/gb_back_vit.c
../../model/gb_back_fsy.c
../../model/gb_back_dma.c
../../model/gb_vere_dpi.c
../../checkers/gb_frame_sync_order_chk.sv
../../checkers/gb_dma_order_chk.sv
tb_fsy_model.sv
