+incdir+../../../rtl/include
+incdir+../../tb
../../../rtl/gb_vote_reg.v
../../../rtl/gb_tc_ctx.v
../../../rtl/gb_tc_job.v
../../../rtl/gb_tc_dec.v
../../checkers/gb_tc_dec_chk.sv
../../tb/gb_tc_model_pkg.sv
../../model/gb_tc_model.c
../../model/gb_tc_cycle.c
../../model/gb_tc_selftest.c
../../model/gb_tc_dpi.c
tb_tc_dec.sv
