# Search correlator: segment sums and |T|^2/4 against the direct sums
[tasks]
n1 cycle
n2 cycle
n4 cycle
n8 cycle
n16 cycle
n32 cycle
n64
square

[options]
cycle: mode prove
cycle: depth 3
n64: mode bmc
n64: depth 32
square: mode bmc
square: depth 2

[engines]
smtbmc bitwuzla

[script]
n1: read_slang -G NLOG2=0 rtl/gb_srch_corr.v gb_srch_corr_cycle_formal.sv --top gb_srch_corr_cycle_formal
n2: read_slang -G NLOG2=1 rtl/gb_srch_corr.v gb_srch_corr_cycle_formal.sv --top gb_srch_corr_cycle_formal
n4: read_slang -G NLOG2=2 rtl/gb_srch_corr.v gb_srch_corr_cycle_formal.sv --top gb_srch_corr_cycle_formal
n8: read_slang -G NLOG2=3 rtl/gb_srch_corr.v gb_srch_corr_cycle_formal.sv --top gb_srch_corr_cycle_formal
n16: read_slang -G NLOG2=4 rtl/gb_srch_corr.v gb_srch_corr_cycle_formal.sv --top gb_srch_corr_cycle_formal
n32: read_slang -G NLOG2=5 rtl/gb_srch_corr.v gb_srch_corr_cycle_formal.sv --top gb_srch_corr_cycle_formal
cycle: prep -top gb_srch_corr_cycle_formal
n64: read_slang -G NLOG2=6 rtl/gb_srch_corr.v gb_srch_corr_formal.sv --top gb_srch_corr_formal
n64: prep -top gb_srch_corr_formal
square: read_slang rtl/gb_srch_corr.v gb_srch_square_formal.sv --top gb_srch_square_formal
square: prep -top gb_srch_square_formal

[files]
rtl/gb_srch_corr.v ../../../rtl/gb_srch_corr.v
gb_srch_corr_formal.sv
gb_srch_corr_cycle_formal.sv
gb_srch_square_formal.sv
