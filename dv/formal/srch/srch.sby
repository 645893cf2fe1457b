# Search correlator: every segment's |T|^2/4 against the direct sum
[tasks]
n64

[options]
mode bmc
depth 32

[engines]
smtbmc bitwuzla

[script]
n64: read_slang -G NLOG2=6 rtl/gb_srch_corr.v gb_srch_corr_formal.sv --top gb_srch_corr_formal
prep -top gb_srch_corr_formal

[files]
rtl/gb_srch_corr.v ../../../rtl/gb_srch_corr.v
gb_srch_corr_formal.sv
