# Return-link FIFO: refusal when full, its count and the order of the words
[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/gb_regs_tx.v rtl/gb_tx_mod.v gb_tx_code_free.sv gb_ram_sp_order.sv gb_tx_fifo_formal.sv --top gb_tx_fifo_formal
prep -top gb_tx_fifo_formal

[files]
rtl/include/gb_params.vh ../../../rtl/include/gb_params.vh
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/gb_regs_tx.v ../../../rtl/gb_regs_tx.v
rtl/gb_tx_mod.v ../../../rtl/gb_tx_mod.v
gb_tx_code_free.sv
gb_ram_sp_order.sv
gb_tx_fifo_formal.sv
