+incdir+../../../rtl/include
../../../rtl/gb_ram_sp.v
../../../rtl/gb_vote_reg.v
../../../rtl/gb_tx_code.v
../../../rtl/gb_tx_mod.v
../../checkers/gb_tx_mod_chk.sv
tb_tx_smoke.sv
