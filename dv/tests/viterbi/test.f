-F ../../../rtl/gb_ttc_large.f
+incdir+../../../rtl/include
../../checkers/gb_viterbi_chk.sv
tb_viterbi.c
tb_viterbi.sv
