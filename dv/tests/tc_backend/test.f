+incdir+../../../rtl/include
+incdir+../cases/tc_backend
../../../rtl/gb_ram_sp.v
../../../rtl/gb_fsy_slots.v
../../../rtl/gb_frame_sync.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_tc_ctx.v
../../../rtl/gb_tc_job.v
../../../rtl/gb_tc_dec.v
../../../rtl/gb_dma_fetch.v
../../../rtl/gb_dma_ring.v
../../../rtl/gb_dma_queue.v
../../../rtl/gb_dma_cut.v
../../../rtl/gb_dma.v
../../checkers/gb_frame_sync_chk.sv
../../checkers/gb_frame_sync_order_chk.sv
../../checkers/gb_tc_dec_chk.sv
../../checkers/gb_dma_chk.sv
../../checkers/gb_dma_fetch_chk.sv
../../checkers/gb_dma_order_chk.sv
../../tb/gb_axi_mem.sv
../../tb/gb_axi_chk.sv
tb_tc_backend.sv
