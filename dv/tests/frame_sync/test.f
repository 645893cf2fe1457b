-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
../../checkers/gb_frame_sync_chk.sv
../../checkers/gb_frame_sync_order_chk.sv
tb_frame_sync.c
tb_frame_sync.sv
