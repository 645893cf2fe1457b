// Probes of the top-level measurement and return-link tests, bound by module name
bind gb_rx_chan gb_meas_phase_probe u_meas_phase_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_ch_code_init(reg_ch_code_init),
    .trk_code_epoch(trk_code_epoch),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .ddc_dop_phase(ddc_dop_phase),
    .ddc_doppler_fcw(ddc_doppler_fcw),
    .seq_state(seq_state),
    .seq_srst(seq_srst),
    .loop_code_lock(loop_code_lock),
    .loop_carr_lock(loop_carr_lock),
    .fsy_lock(fsy_lock),
    .seq_fll_req(seq_fll_req),
    .fqa_upd_valid(fqa_upd_valid)
);

bind gb_tx_mod gb_tx_phase_probe u_tx_phase_probe (
    .clk(clk),
    .rst_n(rst_n),
    .tx_code_chip(tx_code_chip),
    .tx_code_frac(tx_code_frac),
    .tx_code_epoch(tx_code_epoch),
    .tx_slaved(tx_slaved)
);

bind gb_tx_carrier gb_car_phase_probe #(
    .NCH(NCH)
) u_car_phase_probe (
    .clk(clk),
    .rst_n(rst_n),
    .car_phase(car_phase),
    .car_src_word(car_src_word),
    .car_residue(car_residue),
    .car_follow(car_follow),
    .car_pending(car_pending),
    .reg_coh_en(reg_coh_en),
    .reg_coh_ch(reg_coh_ch)
);

bind gb_meas gb_meas_ref_probe #(
    .NCH(NCH)
) u_meas_ref_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_meas_ctrl(reg_meas_ctrl),
    .reg_meas_period(reg_meas_period),
    .reg_meas_trig(reg_meas_trig),
    .core_meas_trig(core_meas_trig),
    .trk_code_epoch(trk_code_epoch),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .ddc_dop_phase(ddc_dop_phase),
    .ddc_doppler_fcw(ddc_doppler_fcw),
    .seq_state(seq_state),
    .seq_srst(seq_srst),
    .loop_code_lock(loop_code_lock),
    .loop_carr_lock(loop_carr_lock),
    .fsy_lock(fsy_lock),
    .tx_code_chip(tx_code_chip),
    .tx_code_frac(tx_code_frac),
    .tx_code_epoch(tx_code_epoch),
    .tx_slaved(tx_slaved),
    .car_phase(car_phase),
    .car_src_word(car_src_word),
    .car_residue(car_residue),
    .car_follow(car_follow),
    .car_pending(car_pending),
    .reg_coh_en(reg_coh_en),
    .reg_coh_ch(reg_coh_ch),
    .meas_rec_valid(meas_rec_valid),
    .meas_rec_data(meas_rec_data),
    .dma_meas_ready(dma_meas_ready),
    .meas_snapshot(meas_snapshot),
    .meas_seq(meas_seq),
    .meas_drop_count(meas_drop_count),
    .meas_evt_record(meas_evt_record),
    .meas_evt_drop(meas_evt_drop),
    .meas_illegal(meas_illegal)
);

bind gb_tx_mod gb_tx_ref_probe u_tx_ref_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_tx_ctrl(reg_tx_ctrl),
    .reg_tx_sf(reg_tx_sf),
    .reg_tx_frame_len(reg_tx_frame_len),
    .reg_tx_code_taps(reg_tx_code_taps),
    .reg_tx_code_init(reg_tx_code_init),
    .reg_code_fcw(reg_code_fcw),
    .reg_tx_wr_valid(reg_tx_wr_valid),
    .reg_tx_wr_data(reg_tx_wr_data),
    .tx_wr_ready(tx_wr_ready),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .seq_track(seq_track),
    .loop_code_lock(loop_code_lock),
    .tx_frame_boundary(tx_frame_boundary),
    .tx_status(tx_status),
    .tx_evt_frame(tx_evt_frame),
    .tx_evt_idle(tx_evt_idle),
    .tx_evt_slot_free(tx_evt_slot_free),
    .tx_chip_on(tx_chip_on),
    .tx_chip_neg(tx_chip_neg),
    .tx_code_chip(tx_code_chip),
    .tx_code_frac(tx_code_frac),
    .tx_code_epoch(tx_code_epoch),
    .tx_slaved(tx_slaved),
    .tx_illegal(tx_illegal)
);
