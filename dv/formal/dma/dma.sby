# DMA: AXI rules, ring ownership, record accounting and the drain bound
[tasks]
axi
drain

[options]
axi: mode bmc
axi: depth 20
drain: mode prove

[engines]
axi: smtbmc bitwuzla
drain: abc pdr

[script]
axi: read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
drain: read_slang -DDRAIN -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
prep -top gb_dma_formal
drain: flatten
drain: abstract -state -enable upset_0 -slice 0:0 w:u_dma.rec_state
drain: abstract -state -enable upset_1 -slice 1:1 w:u_dma.rec_state
drain: abstract -state -enable upset_2 -slice 2:2 w:u_dma.rec_state
drain: abstract -state -enable upset_3 -slice 3:3 w:u_dma.rec_state

[files]
rtl/include/gb_params.vh ../../../rtl/include/gb_params.vh
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/gb_vote_reg.v ../../../rtl/gb_vote_reg.v
rtl/gb_dma_ring.v ../../../rtl/gb_dma_ring.v
rtl/gb_dma_queue.v ../../../rtl/gb_dma_queue.v
rtl/gb_dma_fetch.v ../../../rtl/gb_dma_fetch.v
rtl/gb_dma_cut.v ../../../rtl/gb_dma_cut.v
rtl/gb_dma.v ../../../rtl/gb_dma.v
gb_dma_formal.sv
