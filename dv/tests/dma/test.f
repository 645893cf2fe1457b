-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
../../checkers/gb_dma_chk.sv
tb_dma.sv
