+incdir+../../../rtl/include
+incdir+../../model
../../../rtl/gb_loop_err.v
../../../rtl/gb_loop_lock.v
../../../rtl/gb_loop_mul.v
../../../rtl/gb_loop.v
../../checkers/gb_loop_chk.sv
../../model/gb_back_loop.c
tb_loop.c
tb_loop.sv
