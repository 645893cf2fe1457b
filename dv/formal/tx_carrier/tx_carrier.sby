# Return-link carrier: engine invariants, job and commit bounds, turnaround relation
[tasks]
engine
bounds
relation

[options]
engine: mode prove
engine: depth 1
bounds: mode prove
relation: mode prove
relation: depth 1

[engines]
engine: smtbmc bitwuzla
bounds: abc pdr
relation: smtbmc bitwuzla

[script]
relation: read_slang -DRELATION rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
engine: read_slang rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
bounds: read_slang -DBOUNDS rtl/gb_vote_reg.v rtl/gb_tx_muldiv.v rtl/gb_tx_carrier.v gb_tx_carrier_formal.sv --top gb_tx_carrier_formal
prep -top gb_tx_carrier_formal

[files]
rtl/gb_vote_reg.v ../../../rtl/gb_vote_reg.v
rtl/gb_tx_muldiv.v ../../../rtl/gb_tx_muldiv.v
rtl/gb_tx_carrier.v ../../../rtl/gb_tx_carrier.v
gb_tx_carrier_formal.sv
