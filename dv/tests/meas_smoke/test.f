+incdir+../../../rtl/include
../../../rtl/gb_meas.v
../../checkers/gb_meas_chk.sv
tb_meas_smoke.sv
