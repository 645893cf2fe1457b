+incdir+../../../rtl/include
../../../rtl/gb_regs_seu.v
../../../rtl/gb_regs_ch.v
../../../rtl/gb_regs_tx.v
../../../rtl/gb_regs.v
../../../rtl/gb_irq.v
../../checkers/gb_regs_chk.sv
../../checkers/gb_irq_chk.sv
regs_table.c
tb_regs.sv
