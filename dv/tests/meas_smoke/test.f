+incdir+../../../rtl/include
../../../rtl/gb_vote_reg.v
../../../rtl/gb_meas.v
../../checkers/gb_meas_chk.sv
tb_meas_smoke.sv
