// One receive channel: DDC, AGC, tracking correlators, symbol sync and the
// channel sequencer, with the channel's read-only register words, counter
// events and interrupt events. The core places one per channel and shares
// the loop processor, FFT, search and decoder between them.
module gb_rx_chan #(
    parameter WEAK_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [9:0] adc_data,
    // each unit takes only its fields
    // verilator lint_off UNUSEDSIGNAL
    input wire [31:0] reg_if_fcw,
    input wire [31:0] reg_code_fcw,
    input wire [7:0] reg_ch_ctrl,
    input wire reg_commit_apply,
    input wire [31:0] reg_ch_sf,
    input wire [31:0] reg_ch_code_taps,
    input wire [31:0] reg_ch_code_init,
    input wire [31:0] reg_ch_fll,
    input wire [31:0] reg_ch_agc,
    input wire [31:0] reg_ch_trk,
    input wire [31:0] reg_ch_limits,
    input wire [31:0] reg_ch_frame,
    // verilator lint_on UNUSEDSIGNAL
    input wire [31:0] reg_ch_dop_centre,
    input wire reg_ch_weak_en,
    input wire core_abort_ack,
    input wire core_fault,
    input wire fqa_dop_add_valid,
    input wire [31:0] fqa_dop_delta,
    input wire fqa_upd_valid,
    input wire fqa_upd_in_bound,
    input wire loop_dop_wr_valid,
    input wire [31:0] loop_dop_word,
    input wire loop_code_valid,
    input wire [31:0] loop_code_offset,
    input wire loop_code_lock,
    input wire loop_carr_lock,
    input wire srch_grant,
    input wire srch_code_req,
    input wire [9:0] srch_code_start,
    input wire srch_slew_valid,
    input wire [7:0] srch_slew_frac,
    input wire srch_done,
    input wire srch_found,
    input wire [9:0] srch_target_chip,
    input wire [7:0] srch_target_frac,
    input wire weak_grant,
    input wire weak_done,
    input wire weak_found,
    input wire [9:0] weak_target_chip,
    input wire [7:0] weak_target_frac,
    input wire [31:0] weak_dop_word,
    input wire weak_dop_set_valid,
    input wire [31:0] weak_dop_set_word,
    input wire vit_node_lock,
    input wire fsy_lock,
    input wire fsy_polarity,
    input wire fsy_evt_frame_ok,
    input wire fsy_evt_crc_fail,
    input wire fsy_evt_hdr_fail,
    input wire fsy_evt_drop_slot,
    input wire fsy_evt_drop_lock,
    input wire fsy_evt_drop_fail,
    input wire dma_evt_record,
    input wire dma_evt_drop,
    input wire dma_evt_error,
    output wire ddc_fq_valid,
    output wire [15:0] ddc_fq_i,
    output wire [15:0] ddc_fq_q,
    output wire [31:0] ddc_doppler_fcw,
    output wire [63:0] ddc_dop_phase,
    output wire agc_early_valid,
    output wire [3:0] agc_early_i,
    output wire [3:0] agc_early_q,
    output wire agc_prompt_valid,
    output wire [3:0] agc_prompt_i,
    output wire [3:0] agc_prompt_q,
    output wire trk_chip_valid,
    output wire [3:0] trk_chip_i,
    output wire [3:0] trk_chip_q,
    output wire [9:0] trk_chip_index,
    output wire trk_code_valid,
    output wire trk_code_bit,
    output wire trk_dump_valid,
    output wire trk_dump_half,
    output wire [23:0] trk_early_i,
    output wire [23:0] trk_early_q,
    output wire [23:0] trk_prompt_i,
    output wire [23:0] trk_prompt_q,
    output wire [23:0] trk_late_i,
    output wire [23:0] trk_late_q,
    output wire [9:0] trk_code_chip,
    output wire [31:0] trk_code_frac,
    output wire [31:0] trk_code_epoch,
    output wire sym_boundary,
    output wire sym_valid,
    output wire [2:0] sym_soft,
    output wire sym_lock,
    output wire sym_resync,
    output wire [2:0] seq_state,
    output wire seq_fll_req,
    output wire seq_srch_req,
    output wire seq_weak_req,
    output wire seq_abort,
    output wire seq_track,
    output wire seq_srst,
    output wire seq_illegal,
    output wire [191:0] rx_ch_ro,
    output wire [6:0] rx_cnt_evt,
    output wire [7:0] rx_irq_evt
);

  // shared headers, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  // unit outputs inside the channel
  wire ddc_early_valid;
  wire [17:0] ddc_early_i;
  wire [17:0] ddc_early_q;
  wire ddc_prompt_valid;
  wire [17:0] ddc_prompt_i;
  wire [17:0] ddc_prompt_q;
  wire ddc_late_valid;
  wire [17:0] ddc_late_i;
  wire [17:0] ddc_late_q;

  wire agc_late_valid;
  wire [3:0] agc_late_i;
  wire [3:0] agc_late_q;
  wire [11:0] agc_gain;

  wire trk_early_stb;
  wire trk_prompt_stb;
  wire trk_late_stb;
  wire trk_desp_valid;
  wire [4:0] trk_desp_i;
  wire [4:0] trk_desp_q;

  wire [1:0] seq_dop_owner;
  wire seq_chan_clear;
  wire seq_half_chip;
  wire seq_slew_valid;
  wire [10:0] seq_slew_chips;
  wire [7:0] seq_slew_frac;
  wire seq_dop_set_valid;
  wire [31:0] seq_dop_set_word;
  wire seq_freq_lock;
  wire seq_search_fail;
  wire seq_srst_ack;
  wire seq_evt_track;
  wire seq_evt_lock_loss;
  wire seq_evt_search_fail;
  wire seq_evt_holdoff;

  gb_ddc u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(seq_chan_clear),
      .adc_data(adc_data),
      .reg_if_fcw(reg_if_fcw),
      .seq_dop_owner(seq_dop_owner),
      .fqa_dop_add_valid(fqa_dop_add_valid),
      .fqa_dop_delta(fqa_dop_delta),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .seq_dop_set_valid(seq_dop_set_valid),
      .seq_dop_set_word(seq_dop_set_word),
      .weak_dop_set_valid(weak_dop_set_valid),
      .weak_dop_set_word(weak_dop_set_word),
      .trk_early_stb(trk_early_stb),
      .trk_prompt_stb(trk_prompt_stb),
      .trk_late_stb(trk_late_stb),
      .ddc_early_valid(ddc_early_valid),
      .ddc_early_i(ddc_early_i),
      .ddc_early_q(ddc_early_q),
      .ddc_prompt_valid(ddc_prompt_valid),
      .ddc_prompt_i(ddc_prompt_i),
      .ddc_prompt_q(ddc_prompt_q),
      .ddc_late_valid(ddc_late_valid),
      .ddc_late_i(ddc_late_i),
      .ddc_late_q(ddc_late_q),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .ddc_dop_phase(ddc_dop_phase)
  );

  gb_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(seq_chan_clear),
      .reg_agc_window(reg_ch_agc[AGC_WINDOW_LSB+:AGC_WINDOW_W]),
      .reg_agc_freeze(reg_ch_agc[AGC_FREEZE]),
      .reg_agc_manual(reg_ch_agc[AGC_MANUAL]),
      .reg_agc_target(reg_ch_agc[AGC_TARGET_LSB+:AGC_TARGET_W]),
      .reg_agc_gain(reg_ch_agc[AGC_GAIN_LSB+:AGC_GAIN_W]),
      .ddc_early_valid(ddc_early_valid),
      .ddc_early_i(ddc_early_i),
      .ddc_early_q(ddc_early_q),
      .ddc_prompt_valid(ddc_prompt_valid),
      .ddc_prompt_i(ddc_prompt_i),
      .ddc_prompt_q(ddc_prompt_q),
      .ddc_late_valid(ddc_late_valid),
      .ddc_late_i(ddc_late_i),
      .ddc_late_q(ddc_late_q),
      .agc_early_valid(agc_early_valid),
      .agc_early_i(agc_early_i),
      .agc_early_q(agc_early_q),
      .agc_prompt_valid(agc_prompt_valid),
      .agc_prompt_i(agc_prompt_i),
      .agc_prompt_q(agc_prompt_q),
      .agc_late_valid(agc_late_valid),
      .agc_late_i(agc_late_i),
      .agc_late_q(agc_late_q),
      .agc_gain(agc_gain)
  );

  gb_trk_chan u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(seq_chan_clear),
      .reg_code_fcw(reg_code_fcw),
      .reg_g1_taps(reg_ch_code_taps[CODE_G1_LSB+:GB_LFSR_W]),
      .reg_g2_taps(reg_ch_code_taps[CODE_G2_LSB+:GB_LFSR_W]),
      .reg_g1_init(reg_ch_code_init[CODE_G1_LSB+:GB_LFSR_W]),
      .reg_g2_init(reg_ch_code_init[CODE_G2_LSB+:GB_LFSR_W]),
      .reg_spacing(reg_ch_trk[TRK_SPACING_LSB+:GB_SPACING_W]),
      .reg_dump_len(reg_ch_trk[TRK_DUMP_LEN_LSB+:TRK_DUMP_LEN_W]),
      .seq_half_chip(seq_half_chip),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(seq_slew_chips),
      .seq_slew_frac(seq_slew_frac),
      .seq_abort(seq_abort),
      .sym_boundary(sym_boundary),
      .sym_lock(sym_lock),
      .reg_sf(reg_ch_sf[SF_LSB+:GB_SF_W]),
      .agc_early_valid(agc_early_valid),
      .agc_early_i(agc_early_i),
      .agc_early_q(agc_early_q),
      .agc_prompt_valid(agc_prompt_valid),
      .agc_prompt_i(agc_prompt_i),
      .agc_prompt_q(agc_prompt_q),
      .agc_late_valid(agc_late_valid),
      .agc_late_i(agc_late_i),
      .agc_late_q(agc_late_q),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .trk_early_stb(trk_early_stb),
      .trk_prompt_stb(trk_prompt_stb),
      .trk_late_stb(trk_late_stb),
      .trk_chip_valid(trk_chip_valid),
      .trk_chip_i(trk_chip_i),
      .trk_chip_q(trk_chip_q),
      .trk_chip_index(trk_chip_index),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .trk_desp_valid(trk_desp_valid),
      .trk_desp_i(trk_desp_i),
      .trk_desp_q(trk_desp_q),
      .trk_dump_valid(trk_dump_valid),
      .trk_dump_half(trk_dump_half),
      .trk_early_i(trk_early_i),
      .trk_early_q(trk_early_q),
      .trk_prompt_i(trk_prompt_i),
      .trk_prompt_q(trk_prompt_q),
      .trk_late_i(trk_late_i),
      .trk_late_q(trk_late_q),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .trk_code_epoch(trk_code_epoch)
  );

  // Frame lock never comes in telecommand mode, so the recovery that waits
  // for it is turned off there.
  wire [FRAME_RESYNC_W-1:0] symsync_resync = reg_ch_sf[SF_TC_MODE] ?
      {FRAME_RESYNC_W{1'b0}} : reg_ch_frame[FRAME_RESYNC_LSB+:FRAME_RESYNC_W];

  gb_symsync u_symsync (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(seq_chan_clear),
      .reg_commit_apply(reg_commit_apply),
      .reg_sf(reg_ch_sf[SF_LSB+:GB_SF_W]),
      .reg_sym_passes(reg_ch_sf[SF_SYM_PASSES_LSB+:SF_SYM_PASSES_W]),
      .seq_state(seq_state),
      .loop_carr_lock(loop_carr_lock),
      .reg_frame_len(reg_ch_frame[FRAME_LEN_LSB+:GB_FRAME_LEN_W]),
      .reg_resync(symsync_resync),
      .fsy_lock(fsy_lock),
      .trk_desp_valid(trk_desp_valid),
      .trk_desp_i(trk_desp_i),
      .trk_desp_q(trk_desp_q),
      .sym_boundary(sym_boundary),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .sym_lock(sym_lock),
      .sym_resync(sym_resync)
  );

  gb_chan_seq #(
      .WEAK_EN(WEAK_EN)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .reg_enable(reg_ch_ctrl[CH_CTRL_ENABLE]),
      .reg_srst(reg_ch_ctrl[CH_CTRL_SRST]),
      .reg_acq_sel(reg_ch_ctrl[CH_CTRL_ACQ_SEL_LSB+:CH_CTRL_ACQ_SEL_W]),
      .reg_weak_fallback(reg_ch_ctrl[CH_CTRL_WEAK_FALLBACK]),
      .reg_weak_en(reg_ch_weak_en),
      .reg_sf(reg_ch_sf[SF_LSB+:GB_SF_W]),
      .reg_fll_lock_count(reg_ch_fll[FLL_LOCK_COUNT_LSB+:FLL_LOCK_COUNT_W]),
      .reg_fll_update_limit(reg_ch_fll[FLL_UPDATE_LIMIT_LSB+:FLL_UPDATE_LIMIT_W]),
      .reg_limits(reg_ch_limits),
      .reg_dop_centre(reg_ch_dop_centre),
      .core_abort_ack(core_abort_ack),
      .core_fault(core_fault),
      .fqa_upd_valid(fqa_upd_valid),
      .fqa_upd_in_bound(fqa_upd_in_bound),
      .srch_grant(srch_grant),
      .srch_slew_valid(srch_slew_valid),
      .srch_slew_frac(srch_slew_frac),
      .srch_done(srch_done),
      .srch_found(srch_found),
      .srch_target_chip(srch_target_chip),
      .srch_target_frac(srch_target_frac),
      .weak_grant(weak_grant),
      .weak_done(weak_done),
      .weak_found(weak_found),
      .weak_target_chip(weak_target_chip),
      .weak_target_frac(weak_target_frac),
      .weak_dop_word(weak_dop_word),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .seq_state(seq_state),
      .seq_dop_owner(seq_dop_owner),
      .seq_fll_req(seq_fll_req),
      .seq_srch_req(seq_srch_req),
      .seq_weak_req(seq_weak_req),
      .seq_half_chip(seq_half_chip),
      .seq_abort(seq_abort),
      .seq_chan_clear(seq_chan_clear),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(seq_slew_chips),
      .seq_slew_frac(seq_slew_frac),
      .seq_dop_set_valid(seq_dop_set_valid),
      .seq_dop_set_word(seq_dop_set_word),
      .seq_freq_lock(seq_freq_lock),
      .seq_search_fail(seq_search_fail),
      .seq_srst_ack(seq_srst_ack),
      .seq_evt_track(seq_evt_track),
      .seq_evt_lock_loss(seq_evt_lock_loss),
      .seq_evt_search_fail(seq_evt_search_fail),
      .seq_evt_holdoff(seq_evt_holdoff),
      .seq_illegal(seq_illegal)
  );

  assign seq_track = (seq_state == GB_SEQ_TRACK);
  assign seq_srst  = seq_chan_clear;

  // search result snapshot
  reg [31:0] rx_srch_result;
  reg rx_srst_ack_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_srch_result <= 32'd0;
      rx_srst_ack_s1 <= 1'b0;
    end else begin
      rx_srst_ack_s1 <= seq_srst_ack;
      if (srch_done) begin
        rx_srch_result <= {srch_found, 7'd0, srch_target_frac, 6'd0, srch_target_chip};
      end
    end
  end

  // read-only words
  wire [31:0] rx_status_word;
  assign rx_status_word[CH_STATUS_STATE_LSB+:GB_SEQ_W] = seq_state;
  assign rx_status_word[3] = 1'b0;
  assign rx_status_word[CH_STATUS_SRST_ACK] = seq_srst_ack;
  assign rx_status_word[CH_STATUS_FREQ_LOCK] = seq_freq_lock;
  assign rx_status_word[CH_STATUS_CODE_LOCK] = loop_code_lock;
  assign rx_status_word[CH_STATUS_CARR_LOCK] = loop_carr_lock;
  assign rx_status_word[CH_STATUS_COMMIT_PENDING] = 1'b0;
  assign rx_status_word[CH_STATUS_SEARCH_FAIL] = seq_search_fail;
  assign rx_status_word[CH_STATUS_SYM_LOCK] = sym_lock;
  assign rx_status_word[CH_STATUS_FRAME_LOCK] = fsy_lock;
  assign rx_status_word[CH_STATUS_POLARITY] = fsy_polarity;
  assign rx_status_word[CH_STATUS_NODE_LOCK] = vit_node_lock;
  assign rx_status_word[31:14] = 18'd0;

  assign rx_ch_ro = {
    20'd0,
    agc_gain,
    rx_srch_result,
    8'd0,
    trk_code_frac[24+:8],
    6'd0,
    trk_code_chip,
    loop_code_offset,
    ddc_doppler_fcw,
    rx_status_word
  };

  assign rx_cnt_evt = {
    sym_resync,
    fsy_evt_drop_fail,
    fsy_evt_drop_lock,
    fsy_evt_drop_slot,
    fsy_evt_hdr_fail,
    fsy_evt_crc_fail,
    fsy_evt_frame_ok
  };

  // channel interrupt events
  assign rx_irq_evt[IRQ_FRAME] = dma_evt_record;
  assign rx_irq_evt[IRQ_TRACK] = seq_evt_track;
  assign rx_irq_evt[IRQ_LOCK_LOSS] = seq_evt_lock_loss;
  assign rx_irq_evt[IRQ_SEARCH_FAIL] = seq_evt_search_fail;
  assign rx_irq_evt[IRQ_HOLDOFF] = seq_evt_holdoff;
  assign rx_irq_evt[IRQ_DROP] = fsy_evt_drop_slot | fsy_evt_drop_lock | fsy_evt_drop_fail
      | dma_evt_drop;
  assign rx_irq_evt[IRQ_RING_ERROR] = dma_evt_error;
  assign rx_irq_evt[IRQ_SRST_DONE] = seq_srst_ack & ~rx_srst_ack_s1;

endmodule
