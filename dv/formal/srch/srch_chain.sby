# Search chain: one row update against the recursion over the memory map
[tasks]
n1
n2
n4
n8
n16
n32
n64

[options]
mode prove
n1: depth 20
n2: depth 20
n4: depth 20
n8: depth 20
n16: depth 20
n32: depth 20
n64: depth 26

[engines]
smtbmc bitwuzla

[script]
n1: read_slang -G NLOG2=0 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
n2: read_slang -G NLOG2=1 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
n4: read_slang -G NLOG2=2 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
n8: read_slang -G NLOG2=3 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
n16: read_slang -G NLOG2=4 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
n32: read_slang -G NLOG2=5 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
n64: read_slang -G NLOG2=6 rtl/gb_srch_chain.v gb_ram_sp_track.sv gb_srch_chain_formal.sv --top gb_srch_chain_formal
prep -top gb_srch_chain_formal

[files]
rtl/gb_srch_chain.v ../../../rtl/gb_srch_chain.v
gb_ram_sp_track.sv
gb_srch_chain_formal.sv
