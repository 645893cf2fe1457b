+incdir+../../../rtl/include
+incdir+../cases/tc_smoke
../../../rtl/gb_vote_reg.v
../../../rtl/gb_tc_ctx.v
../../../rtl/gb_tc_job.v
../../../rtl/gb_tc_dec.v
../../checkers/gb_tc_dec_chk.sv
tb_tc_smoke.sv
