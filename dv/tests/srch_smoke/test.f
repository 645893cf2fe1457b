+incdir+../../../rtl/include
../../../rtl/gb_ram_sp.v
../../../rtl/gb_srch_corr.v
../../../rtl/gb_srch_chain.v
../../../rtl/gb_code_search.v
../../checkers/gb_code_search_chk.sv
srch_smoke.c
tb_srch_smoke.sv
