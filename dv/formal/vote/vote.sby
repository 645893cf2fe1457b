# Voted registers: one upset of one copy in any cycle never changes a vote
[tasks]
dma_tmr
meas
tx_code
trk_code
ddc

[options]
mode prove
depth 2

[engines]
dma_tmr: abc pdr
meas: smtbmc yices
tx_code: smtbmc yices
trk_code: smtbmc yices
ddc: smtbmc yices

[script]
dma_tmr: read_slang -I rtl/include rtl/gb_dma_tmr.v gb_dma_tmr_vote.sv --top gb_dma_tmr_vote
meas: read_slang -I rtl/include rtl/gb_meas.v gb_vote_copies.sv gb_meas_vote.sv --top gb_meas_vote
tx_code: read_slang -I rtl/include rtl/gb_tx_code.v gb_vote_copies.sv gb_tx_code_vote.sv --top gb_tx_code_vote
trk_code: read_slang -I rtl/include rtl/gb_trk_code.v gb_vote_copies.sv gb_trk_code_vote.sv --top gb_trk_code_vote
ddc: read_slang -I rtl/include rtl/gb_ddc_freq.v rtl/gb_ddc.v gb_vote_copies.sv gb_ddc_vote.sv --top gb_ddc_vote
prep -auto-top
flatten
dma_tmr: abstract -state -enable upset_a w:u_upset.copy0
dma_tmr: abstract -state -enable upset_b w:u_upset.copy1
dma_tmr: abstract -state -enable upset_c w:u_upset.copy2
meas: abstract -state -enable upset_a w:u_unit.meas_time_a w:u_unit.meas_seq_count_a w:u_unit.meas_drop_total_a w:u_unit.meas_queue_head_a w:u_unit.meas_last_slot_a
meas: abstract -state -enable upset_b w:u_unit.meas_time_b w:u_unit.meas_seq_count_b w:u_unit.meas_drop_total_b w:u_unit.meas_queue_head_b w:u_unit.meas_last_slot_b
meas: abstract -state -enable upset_c w:u_unit.meas_time_c w:u_unit.meas_seq_count_c w:u_unit.meas_drop_total_c w:u_unit.meas_queue_head_c w:u_unit.meas_last_slot_c
tx_code: abstract -state -enable upset_a w:u_unit.tx_hold_rate_a w:u_unit.tx_hold_valid_a w:u_unit.tx_epoch_a
tx_code: abstract -state -enable upset_b w:u_unit.tx_hold_rate_b w:u_unit.tx_hold_valid_b w:u_unit.tx_epoch_b
tx_code: abstract -state -enable upset_c w:u_unit.tx_hold_rate_c w:u_unit.tx_hold_valid_c w:u_unit.tx_epoch_c
trk_code: abstract -state -enable upset_a w:u_unit.trk_epoch0
trk_code: abstract -state -enable upset_b w:u_unit.trk_epoch1
trk_code: abstract -state -enable upset_c w:u_unit.trk_epoch2
ddc: abstract -state -enable upset_a w:u_unit.ddc_dop_cycles0
ddc: abstract -state -enable upset_b w:u_unit.ddc_dop_cycles1
ddc: abstract -state -enable upset_c w:u_unit.ddc_dop_cycles2

[files]
rtl/include/gb_params.vh ../../../rtl/include/gb_params.vh
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/gb_dma_tmr.v ../../../rtl/gb_dma_tmr.v
rtl/gb_meas.v ../../../rtl/gb_meas.v
rtl/gb_tx_code.v ../../../rtl/gb_tx_code.v
rtl/gb_trk_code.v ../../../rtl/gb_trk_code.v
rtl/gb_ddc_freq.v ../../../rtl/gb_ddc_freq.v
rtl/gb_ddc.v ../../../rtl/gb_ddc.v
gb_vote_copies.sv
gb_dma_tmr_vote.sv
gb_meas_vote.sv
gb_tx_code_vote.sv
gb_trk_code_vote.sv
gb_ddc_vote.sv
