# DMA: AXI rules, ring placement, record accounting and the drain bound
[tasks]
axi
ring_place
ring_order
record
drain
drain_cover
ring_deep
record_deep

[options]
axi: mode prove
axi: depth 1
ring_place: mode bmc
ring_place: depth 20
ring_order: mode bmc
ring_order: depth 20
record: mode bmc
record: depth 20
drain: mode prove
drain: depth 1
drain_cover: mode cover
drain_cover: depth 20
drain_cover: vcd_sim on
ring_deep: mode bmc
ring_deep: depth 25
record_deep: mode bmc
record_deep: depth 25

[engines]
axi: smtbmc bitwuzla
ring_place: smtbmc bitwuzla
ring_order: smtbmc bitwuzla
record: smtbmc bitwuzla
drain: smtbmc bitwuzla
drain_cover: smtbmc bitwuzla
ring_deep: smtbmc bitwuzla
record_deep: smtbmc bitwuzla

[script]
axi: read_slang -DAXI_RULES -DQUEUE_HELPERS -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
ring_place: read_slang -DRING_PLACE -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
ring_order: read_slang -DRING_ORDER -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
ring_deep: read_slang -DRING_PLACE -DRING_ORDER -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
record: read_slang -DRECORD_RULES -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
record_deep: read_slang -DRECORD_RULES -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
drain: read_slang -DDRAIN -DQUEUE_HELPERS -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
drain_cover: read_slang -DDRAIN -DDRAIN_COVER -DQUEUE_HELPERS -I rtl/include rtl/gb_vote_reg.v rtl/gb_dma_ring.v rtl/gb_dma_queue.v rtl/gb_dma_fetch.v rtl/gb_dma_cut.v rtl/gb_dma.v gb_dma_formal.sv --top gb_dma_formal
prep -top gb_dma_formal
flatten
drain: abstract -state -enable upset_0 -slice 0:0 w:u_dma.rec_state
drain_cover: abstract -state -enable upset_0 -slice 0:0 w:u_dma.rec_state
drain: abstract -state -enable upset_1 -slice 1:1 w:u_dma.rec_state
drain_cover: abstract -state -enable upset_1 -slice 1:1 w:u_dma.rec_state
drain: abstract -state -enable upset_2 -slice 2:2 w:u_dma.rec_state
drain_cover: abstract -state -enable upset_2 -slice 2:2 w:u_dma.rec_state
drain: abstract -state -enable upset_3 -slice 3:3 w:u_dma.rec_state
drain_cover: abstract -state -enable upset_3 -slice 3:3 w:u_dma.rec_state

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
