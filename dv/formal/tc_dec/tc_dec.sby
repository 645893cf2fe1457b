# Telecommand decoder: accepted codeblocks reach the writes and the offers once, in order
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_tc_ctx.v rtl/gb_tc_job.v rtl/gb_tc_dec.v gb_tc_dec_formal.sv --top gb_tc_dec_formal
prep -top gb_tc_dec_formal

[files]
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/include/gb_tc_synd.vh ../../../rtl/include/gb_tc_synd.vh
rtl/gb_vote_reg.v ../../../rtl/gb_vote_reg.v
rtl/gb_tc_ctx.v ../../../rtl/gb_tc_ctx.v
rtl/gb_tc_job.v ../../../rtl/gb_tc_job.v
rtl/gb_tc_dec.v ../../../rtl/gb_tc_dec.v
gb_tc_dec_formal.sv
