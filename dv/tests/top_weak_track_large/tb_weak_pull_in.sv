// Pull-in of one receive channel and the loop processor from a set weak-search handoff error
`timescale 1ns / 1ps
module tb_weak_pull_in;
  import gb_regs_pkg::*;

  import "DPI-C" function chandle gb_stim_new(int seed, real chip_snr_db, real doppler_hz, real doppler_rate,
                                              real carrier_phase, real code_phase, int sf, int m0, int taps,
                                              int init);
  import "DPI-C" function void gb_stim_random_symbols(chandle handle, int count, int seed);
  import "DPI-C" function int gb_stim_next_sample(chandle handle);
  import "DPI-C" function real gb_stim_true_code_phase(chandle handle);
  import "DPI-C" function real gb_stim_true_doppler(chandle handle);

  localparam real FS_HZ = 81.92e6;
  localparam real HZ_PER_LSB = FS_HZ / 4294967296.0;
  localparam int ST_FREQ_ACQ = 1;
  localparam int ST_WEAK_SEARCH = 3;
  localparam int ST_PULL_IN = 4;
  localparam int ST_TRACK = 5;
  localparam int AGC_SETTLE = 50000;
  // whole chips moved by the handoff slew
  localparam int SLEW_CHIPS = 137;

  // Settings for weak signals from the tracking specification. Only SPACING
  // and DLL_GAIN differ between the spacings of 13 and 26.
  logic [31:0] trk_word = 32'h02AA_000D;
  logic [31:0] loop0_word = 32'h306C_0020;
  logic [31:0] loop1_word = 32'h6844_0580;
  logic [31:0] loop2_word = 32'h3366_5B6C;
  logic [31:0] limits_word = 32'h1010_4080;

  int sf = 2046;
  real snr = -35.0;
  real doppler = -3400.0;
  int spacing = -1;
  int stim_seed = 61;
  real code_set = 0.5;
  real bins_set = 0.5;
  longint track_limit = 0;
  longint hold = 10922650;
  // Doppler word against the carrier at the end of the hold, as trk_pull_in_sf2046_weak checks it
  real doppler_bound = 20.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.1035 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  chandle source;
  bit source_on = 1'b0;
  logic [9:0] adc_data = '0;
  logic [7:0] reg_ch_ctrl = '0;
  logic [31:0] reg_ch_dop_centre = '0;
  logic fqa_upd_valid = 1'b0;
  logic weak_done = 1'b0;
  logic weak_found = 1'b0;
  logic [9:0] weak_target_chip = '0;
  logic [31:0] weak_dop_word = '0;

  always @(posedge clk) adc_data <= source_on ? 10'(gb_stim_next_sample(source)) : 10'd0;

  wire ddc_fq_valid;
  wire [15:0] ddc_fq_i, ddc_fq_q;
  wire [31:0] ddc_doppler_fcw;
  wire [63:0] ddc_dop_phase;
  wire agc_early_valid, agc_prompt_valid;
  wire [3:0] agc_early_i, agc_early_q, agc_prompt_i, agc_prompt_q;
  wire trk_chip_valid, trk_code_valid, trk_code_bit, trk_dump_valid, trk_dump_half;
  wire [3:0] trk_chip_i, trk_chip_q;
  wire [9:0] trk_chip_index, trk_code_chip;
  wire [23:0] trk_early_i, trk_early_q, trk_prompt_i, trk_prompt_q, trk_late_i, trk_late_q;
  wire [31:0] trk_code_frac, trk_code_epoch;
  wire sym_boundary, sym_valid;
  wire [2:0] sym_soft, seq_state;
  wire seq_fll_req, seq_srch_req, seq_weak_req, seq_abort, seq_track, seq_srst, seq_illegal;
  wire [191:0] rx_ch_ro;
  wire [6:0] rx_cnt_evt;
  wire [7:0] rx_irq_evt;
  wire loop_dop_wr_valid, loop_code_valid, loop_code_lock, loop_carr_lock, loop_abort_ack;
  wire [31:0] loop_dop_word, loop_code_offset;
  wire loop_illegal, loop_fault;

  gb_rx_chan #(
      .WEAK_EN(1)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .reg_if_fcw(REG_IF_FCW_RST),
      .reg_code_fcw(REG_CODE_FCW_RST),
      .reg_ch_ctrl(reg_ch_ctrl),
      .reg_commit_apply(1'b0),
      .reg_ch_sf(32'(sf)),
      .reg_ch_code_taps(REG_CH_CODE_TAPS_RST),
      .reg_ch_code_init(REG_CH_CODE_INIT_RST),
      .reg_ch_fll((REG_CH_FLL_RST & ~32'h0000_F000) | (32'd1 << FLL_LOCK_COUNT_LSB)),
      .reg_ch_agc(REG_CH_AGC_RST),
      .reg_ch_trk(trk_word),
      .reg_ch_limits(limits_word),
      .reg_ch_frame(REG_CH_FRAME_RST),
      .reg_ch_dop_centre(reg_ch_dop_centre),
      .reg_ch_weak_en(1'b1),
      .core_abort_ack(loop_abort_ack),
      .core_fault(1'b0),
      .fqa_dop_add_valid(1'b0),
      .fqa_dop_delta(32'd0),
      .fqa_upd_valid(fqa_upd_valid),
      .fqa_upd_in_bound(1'b1),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .srch_grant(1'b0),
      .srch_code_req(1'b0),
      .srch_code_start(10'd0),
      .srch_slew_valid(1'b0),
      .srch_slew_frac(8'd0),
      .srch_done(1'b0),
      .srch_found(1'b0),
      .srch_target_chip(10'd0),
      .srch_target_frac(8'd0),
      .weak_grant(seq_weak_req),
      .weak_done(weak_done),
      .weak_found(weak_found),
      .weak_target_chip(weak_target_chip),
      .weak_target_frac(8'd0),
      .weak_dop_word(weak_dop_word),
      .weak_dop_set_valid(1'b0),
      .weak_dop_set_word(32'd0),
      .vit_node_lock(1'b0),
      .fsy_lock(1'b0),
      .fsy_polarity(1'b0),
      .fsy_evt_frame_ok(1'b0),
      .fsy_evt_crc_fail(1'b0),
      .fsy_evt_hdr_fail(1'b0),
      .fsy_evt_drop_slot(1'b0),
      .fsy_evt_drop_lock(1'b0),
      .fsy_evt_drop_fail(1'b0),
      .dma_evt_record(1'b0),
      .dma_evt_drop(1'b0),
      .dma_evt_error(1'b0),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .ddc_dop_phase(ddc_dop_phase),
      .agc_early_valid(agc_early_valid),
      .agc_early_i(agc_early_i),
      .agc_early_q(agc_early_q),
      .agc_prompt_valid(agc_prompt_valid),
      .agc_prompt_i(agc_prompt_i),
      .agc_prompt_q(agc_prompt_q),
      .trk_chip_valid(trk_chip_valid),
      .trk_chip_i(trk_chip_i),
      .trk_chip_q(trk_chip_q),
      .trk_chip_index(trk_chip_index),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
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
      .trk_code_epoch(trk_code_epoch),
      .sym_boundary(sym_boundary),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .sym_resync(),
      .seq_state(seq_state),
      .seq_fll_req(seq_fll_req),
      .seq_srch_req(seq_srch_req),
      .seq_weak_req(seq_weak_req),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .seq_srst(seq_srst),
      .seq_illegal(seq_illegal),
      .rx_ch_ro(rx_ch_ro),
      .rx_cnt_evt(rx_cnt_evt),
      .rx_irq_evt(rx_irq_evt)
  );

  gb_loop #(
      .NCH(1)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .reg_loop0(loop0_word),
      .reg_loop1(loop1_word),
      .reg_loop2(loop2_word),
      .seq_state(seq_state),
      .seq_abort(seq_abort),
      .reg_sf(15'(sf)),
      .reg_dump_len(trk_word[TRK_DUMP_LEN_LSB+:10]),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .trk_dump_valid(trk_dump_valid),
      .trk_dump_half(trk_dump_half),
      .trk_early_i(trk_early_i),
      .trk_early_q(trk_early_q),
      .trk_prompt_i(trk_prompt_i),
      .trk_prompt_q(trk_prompt_q),
      .trk_late_i(trk_late_i),
      .trk_late_q(trk_late_q),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .loop_abort_ack(loop_abort_ack),
      .loop_illegal(loop_illegal),
      .loop_fault(loop_fault)
  );

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s (cycle %0d)", text, cycle);
  endfunction

  always @(posedge clk) if (rst_n && (seq_illegal || loop_illegal)) fail("illegal state without an upset");

  function automatic real wrap_chips(real x);
    x = x - 1023.0 * $floor(x / 1023.0);
    if (x > 511.5) x -= 1023.0;
    return x;
  endfunction

  function automatic real nco_chips();
    return real'(trk_code_chip) + real'(trk_code_frac) / 4294967296.0;
  endfunction

  function automatic real code_error();
    return wrap_chips(gb_stim_true_code_phase(source) - nco_chips());
  endfunction

  // the Doppler word holds the alias, which is minus the RF Doppler
  function automatic real doppler_error_hz();
    return -real'($signed(ddc_doppler_fcw)) * HZ_PER_LSB - gb_stim_true_doppler(source);
  endfunction

  task automatic cycles(longint n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  initial begin
    longint start;
    longint pull_in_at;
    longint track_at;
    longint end_at;
    int losses;
    int step;
    real bin_hz;
    real handoff_chips;
    real handoff_hz;
    real final_chips;
    real final_hz;
    logic [31:0] centre;
    int random_place;

    pull_in_at = -1;
    track_at = -1;
    losses = 0;
    random_place = 0;
    handoff_chips = 0.0;
    handoff_hz = 0.0;
    final_chips = 0.0;
    final_hz = 0.0;
    void'($value$plusargs("sf=%d", sf));
    void'($value$plusargs("snr=%f", snr));
    void'($value$plusargs("stim_seed=%d", stim_seed));
    void'($value$plusargs("random_place=%d", random_place));
    if (random_place != 0) begin
      process::self().srandom(stim_seed);
      doppler = (real'($urandom_range(12000)) / 1000.0 - 6.0) * 3.069e6 / real'(sf);
    end
    void'($value$plusargs("doppler=%f", doppler));
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("code=%f", code_set));
    void'($value$plusargs("bins=%f", bins_set));
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("doppler_bound=%f", doppler_bound));
    void'($value$plusargs("trk=%h", trk_word));
    void'($value$plusargs("loop0=%h", loop0_word));
    void'($value$plusargs("loop1=%h", loop1_word));
    void'($value$plusargs("loop2=%h", loop2_word));
    void'($value$plusargs("limits=%h", limits_word));
    // TRACK must come before LIMIT_PULL_IN sends the channel back to the search
    track_limit = (limits_word[7:0] == 8'd0 ? 256 : longint'(limits_word[7:0])) * 1048576 + 2000000;
    void'($value$plusargs("track_limit=%d", track_limit));
    if (spacing >= 0) trk_word = (trk_word & ~32'h1F) | 32'(spacing);
    spacing = int'(trk_word[4:0]);
    if (!$test$plusargs("loop0=")) loop0_word = spacing == 26 ? 32'h306C_0040 : 32'h306C_0020;
    step = int'($floor(128.0 * real'(REG_CODE_FCW_RST) / real'(sf) + 0.5));
    bin_hz = real'(step) / 128.0 * HZ_PER_LSB;
    $display("SF %0d, %0.1f dB chip SNR, Doppler %0.1f Hz, spacing %0d, stimulus seed %0d, handoff %0.3f chips and %0.3f bins off",
             sf, snr, doppler, spacing, stim_seed, code_set, bins_set);
    $display("CH_TRK 0x%08h, CH_LOOP0 0x%08h, CH_LOOP1 0x%08h, CH_LOOP2 0x%08h, CH_LIMITS 0x%08h, bin %0.1f Hz",
             trk_word, loop0_word, loop1_word, loop2_word, limits_word, bin_hz);

    // the centre word on the carrier, so that the aided code rate matches the stimulus
    centre = 32'($rtoi(-doppler / HZ_PER_LSB));
    reg_ch_dop_centre = centre;
    source = gb_stim_new(stim_seed * 16, snr, doppler, 0.0, 0.25, 517.3, sf, 3, REG_CH_CODE_TAPS_RST,
                         REG_CH_CODE_INIT_RST);
    gb_stim_random_symbols(source, 4096, stim_seed * 16 + 1);
    cycles(4);
    rst_n = 1'b1;
    source_on = 1'b1;
    cycles(4);

    // one in-bound FLL update takes the WEAK select into WEAK_SEARCH
    reg_ch_ctrl = 8'h01 | (8'(ACQ_SEL_WEAK) << CH_CTRL_ACQ_SEL_LSB) | (8'h1 << CH_CTRL_WEAK_FALLBACK);
    start = cycle;
    while (int'(seq_state) != ST_FREQ_ACQ && cycle - start < 1000) cycles(1);
    cycles(AGC_SETTLE);
    fqa_upd_valid = 1'b1;
    cycles(1);
    fqa_upd_valid = 1'b0;
    start = cycle;
    while (!seq_weak_req && cycle - start < 1000) cycles(1);
    if (int'(seq_state) != ST_WEAK_SEARCH || !seq_weak_req) fail($sformatf("no WEAK_SEARCH request, state %0d", seq_state));

    // The received code is placed SLEW_CHIPS + code_set chips ahead of the
    // prompt NCO, and the handoff slews the whole chips. The request is sent
    // at about 0.3 chip, so that the slew takes effect 13.2 chips later near
    // the middle of a chip, away from a prompt strobe.
    cycles(2000);
    source = gb_stim_new(stim_seed * 16 + 2, snr, doppler, 0.0, 0.25,
                         nco_chips() + real'(SLEW_CHIPS) + code_set, sf, 3, REG_CH_CODE_TAPS_RST,
                         REG_CH_CODE_INIT_RST);
    gb_stim_random_symbols(source, 4096, stim_seed * 16 + 3);
    cycles(200);
    do cycles(1); while (real'(trk_code_frac) / 4294967296.0 < 0.27 || real'(trk_code_frac) / 4294967296.0 >= 0.33);
    weak_target_chip = 10'((int'(trk_code_chip) + SLEW_CHIPS) % 1023);
    weak_dop_word = centre + 32'($rtoi(bins_set * real'(step) / 128.0));
    weak_done = 1'b1;
    weak_found = 1'b1;
    cycles(1);
    weak_done  = 1'b0;
    weak_found = 1'b0;

    start = cycle;
    while (int'(seq_state) != ST_PULL_IN && cycle - start < 100) cycles(1);
    if (int'(seq_state) != ST_PULL_IN) fail($sformatf("no PULL_IN after the handoff, state %0d", seq_state));
    else begin
      pull_in_at = cycle;
      cycles(400);
      handoff_chips = code_error();
      handoff_hz = doppler_error_hz();
      $display("cycle %0d: PULL_IN, handoff %0.3f chips and %0.1f Hz (%0.3f bins) from the stimulus", pull_in_at,
               handoff_chips, handoff_hz, handoff_hz / bin_hz);
      while (int'(seq_state) == ST_PULL_IN && cycle - pull_in_at < track_limit) cycles(1024);
      if (int'(seq_state) == ST_TRACK) begin
        track_at = cycle;
        $display("cycle %0d: TRACK %0d cycles (%0.1f ms) after PULL_IN, Doppler error %0.1f Hz, code error %0.3f chips",
                 cycle, cycle - pull_in_at, real'(cycle - pull_in_at) / 81920.0, doppler_error_hz(), code_error());
      end else if (int'(seq_state) == ST_PULL_IN) fail($sformatf("no TRACK within %0d cycles of PULL_IN", track_limit));
      else fail($sformatf("PULL_IN left for state %0d after %0d cycles", seq_state, cycle - pull_in_at));
    end

    // held for the set time; a loss of lock ends the run
    if (track_at >= 0) begin
      while (int'(seq_state) == ST_TRACK && cycle - track_at < hold) cycles(1024);
      if (int'(seq_state) != ST_TRACK) begin
        losses = 1;
        fail($sformatf("TRACK left for state %0d after %0d cycles", seq_state, cycle - track_at));
      end
      end_at = cycle;
      final_chips = code_error();
      final_hz = doppler_error_hz();
      $display("cycle %0d: code error %0.3f chips and Doppler error %0.1f Hz after %0d cycles of TRACK", cycle,
               final_chips, final_hz, cycle - track_at);
      if (final_hz > doppler_bound || final_hz < -doppler_bound)
        fail($sformatf("Doppler error %0.1f Hz after TRACK, bound %0.0f Hz", final_hz, doppler_bound));
    end

    $display("RESULT weak_pull_in sf %0d snr %0.1f spacing %0d seed %0d doppler %0.1f code_set %0.3f bins_set %0.3f handoff_chips %0.3f handoff_bins %0.3f track %0d track_ms %0.2f losses %0d held_ms %0.2f code_chips %0.3f doppler_hz %0.1f errors %0d %s",
             sf, snr, spacing, stim_seed, doppler, code_set, bins_set, handoff_chips, handoff_hz / bin_hz,
             track_at >= 0, track_at >= 0 ? real'(track_at - pull_in_at) / 81920.0 : -1.0, losses,
             track_at >= 0 ? real'(end_at - track_at) / 81920.0 : 0.0, final_chips, final_hz, errors,
             errors == 0 ? "PASS" : "FAIL");
    if (errors == 0) $display("TEST PASSED");
    else $display("test failed with %0d errors", errors);
    $finish;
  end

  initial begin
    longint limit;
    limit = 400000000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", limit);
  end
endmodule
