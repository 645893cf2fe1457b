# Return-link carrier: engine invariants, job and commit bounds, turnaround relation
[tasks]
engine
bounds
relation
parts_m5n7 parts
parts_m5n7_neg parts
parts_m7n5 parts
parts_m7n5_neg parts
parts_m3n1 parts
parts_m3n1_neg parts
parts_m0n3 parts
parts_m0n3_neg parts
relation_m5n7 fixed
relation_m5n7_neg fixed
relation_m7n5 fixed
relation_m7n5_neg fixed
relation_m3n1 fixed
relation_m3n1_neg fixed
relation_m0n3 fixed
relation_m0n3_neg fixed

[options]
engine: mode prove
engine: depth 1
bounds: mode prove
relation: mode prove
relation: depth 1
parts: mode prove
parts: depth 1
fixed: mode bmc
fixed: depth 20

[engines]
engine: smtbmc bitwuzla
bounds: abc pdr
relation: smtbmc bitwuzla
parts: smtbmc bitwuzla
fixed: smtbmc bitwuzla

[script]
relation: read_slang -DRELATION rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m5n7: read_slang -DPARTS -G FIXED=1 -G FIXED_M=5 -G FIXED_N=7 -G FIXED_K=6 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m5n7: read_slang -DRELATION -G FIXED=1 -G FIXED_M=5 -G FIXED_N=7 -G FIXED_K=6 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m5n7_neg: read_slang -DPARTS -G FIXED=1 -G FIXED_M=5 -G FIXED_N=7 -G FIXED_K=0 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m5n7_neg: read_slang -DRELATION -G FIXED=1 -G FIXED_M=5 -G FIXED_N=7 -G FIXED_K=0 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m7n5: read_slang -DPARTS -G FIXED=1 -G FIXED_M=7 -G FIXED_N=5 -G FIXED_K=0 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m7n5: read_slang -DRELATION -G FIXED=1 -G FIXED_M=7 -G FIXED_N=5 -G FIXED_K=0 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m7n5_neg: read_slang -DPARTS -G FIXED=1 -G FIXED_M=7 -G FIXED_N=5 -G FIXED_K=4 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m7n5_neg: read_slang -DRELATION -G FIXED=1 -G FIXED_M=7 -G FIXED_N=5 -G FIXED_K=4 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m3n1: read_slang -DPARTS -G FIXED=1 -G FIXED_M=3 -G FIXED_N=1 -G FIXED_K=0 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m3n1: read_slang -DRELATION -G FIXED=1 -G FIXED_M=3 -G FIXED_N=1 -G FIXED_K=0 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m3n1_neg: read_slang -DPARTS -G FIXED=1 -G FIXED_M=3 -G FIXED_N=1 -G FIXED_K=0 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m3n1_neg: read_slang -DRELATION -G FIXED=1 -G FIXED_M=3 -G FIXED_N=1 -G FIXED_K=0 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m0n3: read_slang -DPARTS -G FIXED=1 -G FIXED_M=0 -G FIXED_N=3 -G FIXED_K=2 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m0n3: read_slang -DRELATION -G FIXED=1 -G FIXED_M=0 -G FIXED_N=3 -G FIXED_K=2 -G FIXED_NEG=0 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
parts_m0n3_neg: read_slang -DPARTS -G FIXED=1 -G FIXED_M=0 -G FIXED_N=3 -G FIXED_K=0 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
relation_m0n3_neg: read_slang -DRELATION -G FIXED=1 -G FIXED_M=0 -G FIXED_N=3 -G FIXED_K=0 -G FIXED_NEG=1 rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
engine: read_slang rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
bounds: read_slang -DBOUNDS rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
prep -top gb_tx_carrier_formal

[files]
rtl/gb_vote_reg.v ../../../rtl/gb_vote_reg.v
rtl/gb_tx_muldiv.v ../../../rtl/gb_tx_muldiv.v
rtl/gb_tx_carrier.v ../../../rtl/gb_tx_carrier.v
gb_tx_carrier_formal.sv
