+incdir+../../../rtl/include
+incdir+../../model
../../tb/gb_regs_pkg.sv
../../../rtl/gb_symsync.v
../../checkers/gb_symsync_chk.sv
../../model/gb_back_sym.c
symsync_snr.c
tb_symsync_snr.sv
