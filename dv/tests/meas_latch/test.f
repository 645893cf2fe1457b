+incdir+../../../rtl/include
../../../rtl/gb_sync.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_meas.v
../../checkers/gb_meas_chk.sv
../../checkers/gb_meas_order_chk.sv
../../model/gb_meas_model.c
../../model/gb_meas_dpi.c
gb_meas_ref_probe.sv
tb_meas_latch.sv
