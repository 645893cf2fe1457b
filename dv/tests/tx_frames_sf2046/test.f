+incdir+../../../rtl/include
+incdir+../tx_frames_sf12
../../../rtl/gb_ram_sp.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_tx_code.v
../../../rtl/gb_tx_mod.v
../../checkers/gb_tx_mod_chk.sv
../../model/gb_rx_code.c
../../model/gb_tx_model.c
../../model/gb_tx_rx.c
../../model/gb_tx_dpi.c
../tx_frames_sf12/gb_tx_ref_probe.sv
tb_tx_frames_sf2046.sv
