# Voted registers: one upset of one copy in any cycle never changes a vote
[tasks]
vote_reg
meas
tx_code
trk_code
ddc

[options]
mode prove
depth 2

[engines]
vote_reg: abc pdr
meas: smtbmc yices
tx_code: smtbmc yices
trk_code: smtbmc yices
ddc: smtbmc yices

[script]
vote_reg: read_slang -I rtl/include rtl/gb_vote_reg.v gb_vote_reg_vote.sv --top gb_vote_reg_vote
meas: read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_meas.v gb_vote_copies.sv gb_meas_vote.sv --top gb_meas_vote
tx_code: read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_tx_code.v gb_vote_copies.sv gb_tx_code_vote.sv --top gb_tx_code_vote
trk_code: read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_trk_code.v gb_vote_copies.sv gb_trk_code_vote.sv --top gb_trk_code_vote
ddc: read_slang -I rtl/include rtl/gb_vote_reg.v rtl/gb_ddc_freq.v rtl/gb_ddc.v gb_vote_copies.sv gb_ddc_vote.sv --top gb_ddc_vote
prep -auto-top
flatten
vote_reg: abstract -state -enable upset_a w:u_upset.copy0
vote_reg: abstract -state -enable upset_b w:u_upset.copy1
vote_reg: abstract -state -enable upset_c w:u_upset.copy2
meas: abstract -state -enable upset_a w:u_unit.u_meas_time.copy0 w:u_unit.u_meas_seq_count.copy0 w:u_unit.u_meas_drop_total.copy0 w:u_unit.u_meas_queue_head.copy0 w:u_unit.u_meas_queue_tail.copy0
meas: abstract -state -enable upset_b w:u_unit.u_meas_time.copy1 w:u_unit.u_meas_seq_count.copy1 w:u_unit.u_meas_drop_total.copy1 w:u_unit.u_meas_queue_head.copy1 w:u_unit.u_meas_queue_tail.copy1
meas: abstract -state -enable upset_c w:u_unit.u_meas_time.copy2 w:u_unit.u_meas_seq_count.copy2 w:u_unit.u_meas_drop_total.copy2 w:u_unit.u_meas_queue_head.copy2 w:u_unit.u_meas_queue_tail.copy2
tx_code: abstract -state -enable upset_a w:u_unit.u_tx_hold_rate.copy0 w:u_unit.u_tx_hold_valid.copy0 w:u_unit.u_tx_epoch.copy0
tx_code: abstract -state -enable upset_b w:u_unit.u_tx_hold_rate.copy1 w:u_unit.u_tx_hold_valid.copy1 w:u_unit.u_tx_epoch.copy1
tx_code: abstract -state -enable upset_c w:u_unit.u_tx_hold_rate.copy2 w:u_unit.u_tx_hold_valid.copy2 w:u_unit.u_tx_epoch.copy2
trk_code: abstract -state -enable upset_a w:u_unit.u_trk_epoch.copy0
trk_code: abstract -state -enable upset_b w:u_unit.u_trk_epoch.copy1
trk_code: abstract -state -enable upset_c w:u_unit.u_trk_epoch.copy2
ddc: abstract -state -enable upset_a w:u_unit.u_ddc_dop_cycles.copy0
ddc: abstract -state -enable upset_b w:u_unit.u_ddc_dop_cycles.copy1
ddc: abstract -state -enable upset_c w:u_unit.u_ddc_dop_cycles.copy2

[files]
rtl/include/gb_params.vh ../../../rtl/include/gb_params.vh
rtl/include/gb_regmap.vh ../../../rtl/include/gb_regmap.vh
rtl/gb_vote_reg.v ../../../rtl/gb_vote_reg.v
rtl/gb_meas.v ../../../rtl/gb_meas.v
rtl/gb_tx_code.v ../../../rtl/gb_tx_code.v
rtl/gb_trk_code.v ../../../rtl/gb_trk_code.v
rtl/gb_ddc_freq.v ../../../rtl/gb_ddc_freq.v
rtl/gb_ddc.v ../../../rtl/gb_ddc.v
gb_vote_copies.sv
gb_vote_reg_vote.sv
gb_meas_vote.sv
gb_tx_code_vote.sv
gb_trk_code_vote.sv
gb_ddc_vote.sv
