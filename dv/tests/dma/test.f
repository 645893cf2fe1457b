+incdir+../../../rtl/include
../../../rtl/gb_vote_reg.v
../../../rtl/gb_dma_fetch.v
../../../rtl/gb_dma_ring.v
../../../rtl/gb_dma_queue.v
../../../rtl/gb_dma_cut.v
../../../rtl/gb_dma.v
../../checkers/gb_dma_chk.sv
../../checkers/gb_dma_fetch_chk.sv
../../checkers/gb_dma_order_chk.sv
../../tb/gb_axi_chk.sv
tb_dma.sv
