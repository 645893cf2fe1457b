+incdir+../../../rtl/include
../../../rtl/gb_vote_reg.v
../../../rtl/gb_tx_muldiv.v
../../../rtl/gb_tx_carrier.v
../../checkers/gb_tx_carrier_chk.sv
../../model/gb_car_model.c
../../model/gb_car_dpi.c
tb_tx_carrier.sv
