+incdir+../../../rtl/include
+incdir+../../model
../../../rtl/gb_vote_reg.v
../../../rtl/gb_dma_fetch.v
../../../rtl/gb_dma_ring.v
../../../rtl/gb_dma_queue.v
../../../rtl/gb_dma_cut.v
../../../rtl/gb_dma.v
../../checkers/gb_dma_chk.sv
../../checkers/gb_dma_fetch_chk.sv
../../model/gb_model_back.c
../../model/gb_back_vit.c
../../model/gb_back_fsy.c
../../model/gb_back_dma.c
../../model/gb_back_dpi.c
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
tb_dma_model.sv
