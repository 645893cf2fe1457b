# Measurement latch: one record or one drop per trigger, order, one-cycle fields
[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_meas.v gb_meas_formal.sv --top gb_meas_formal
prep -top gb_meas_formal

[files]
rtl/include/gb_params.vh ../../../rtl/include/gb_params.vh
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/gb_vote_reg.v ../../../rtl/gb_vote_reg.v
rtl/gb_meas.v ../../../rtl/gb_meas.v
gb_meas_formal.sv
