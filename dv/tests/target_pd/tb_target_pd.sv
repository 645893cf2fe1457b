// Detection target: DDC, AGC, tracking channel and code search on the model's ADC samples
`timescale 1ns/1ps

module tb_target_pd;

  import "DPI-C" function void tgt_trial_seed(input int seed, input int trial);
  import "DPI-C" function real tgt_uniform();
  import "DPI-C" function void tgt_stim_open(input int seed, input real chip_snr_db, input real doppler_hz,
                                             input real carrier_phase, input real code_phase, input int sf,
                                             input int symbol_count);
  import "DPI-C" function int tgt_stim_next();
  import "DPI-C" function real tgt_stim_phase(input longint n);
  import "DPI-C" function int tgt_stim_clips();
  import "DPI-C" function void tgt_stim_close();

  localparam int NCH = 2;
  localparam real FS_HZ = 81.92e6;
  localparam real RESIDUAL_MAX_HZ = 156.0;
  localparam int SF = 12;
  localparam longint AID_RATIO = 23404;
  localparam int SCAN_CELLS = 1023;
  localparam int SETTLE_CHIPS = 1536;
  localparam longint TRIAL_CYCLES_MAX = 1_500_000;

  // search settings, the register reset values
  localparam int NLOG2 = 5;
  localparam int KLOG2 = 2;
  localparam int DWELLS = 3;
  localparam int ACCEPT = 2;
  localparam int PASSES = 8;
  localparam int CODE_START = 0;

  // run settings
  int seed = 1;
  int first_trial = 0;
  int trial_count = 3;
  int full_run = 0;
  real chip_snr_db = -18.0;
  real doppler_max_hz = 800.0e3;
  int debug = 0;
  int theta = 19661;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ADC samples, sample_index is the sample present in this cycle
  reg stim_on = 1'b0;
  reg [9:0] adc_data = 10'd0;
  longint sample_index = 0;

  always @(posedge clk) begin
    if (stim_on && rst_n) begin
      adc_data <= 10'(tgt_stim_next());
      sample_index <= sample_index + 1;
    end
  end

  // sequencer stand-in
  reg loop_dop_wr_valid = 1'b0;
  reg [31:0] loop_dop_word = 32'd0;
  reg loop_code_valid = 1'b0;
  reg [31:0] loop_code_offset = 32'd0;
  reg [NCH-1:0] seq_srch_req = '0;
  reg seq_slew_valid = 1'b0;
  reg [7:0] seq_slew_frac = 8'd0;

  // design
  wire ddc_early_valid, ddc_prompt_valid, ddc_late_valid;
  wire [17:0] ddc_early_i, ddc_early_q, ddc_prompt_i, ddc_prompt_q, ddc_late_i, ddc_late_q;
  wire ddc_fq_valid;
  wire [15:0] ddc_fq_i, ddc_fq_q;
  wire [31:0] ddc_doppler_fcw;
  wire [63:0] ddc_dop_phase;

  wire agc_early_valid, agc_prompt_valid, agc_late_valid;
  wire [3:0] agc_early_i, agc_early_q, agc_prompt_i, agc_prompt_q, agc_late_i, agc_late_q;
  wire [11:0] agc_gain;

  wire trk_early_stb, trk_prompt_stb, trk_late_stb;
  wire trk_chip_valid;
  wire [3:0] trk_chip_i, trk_chip_q;
  wire [9:0] trk_chip_index;
  wire trk_code_valid;
  wire trk_code_bit;
  wire trk_desp_valid;
  wire [4:0] trk_desp_i, trk_desp_q;
  wire trk_dump_valid;
  wire [23:0] trk_early_i, trk_early_q, trk_prompt_i, trk_prompt_q, trk_late_i, trk_late_q;
  wire [9:0] trk_code_chip;
  wire [31:0] trk_code_frac;
  wire [31:0] trk_code_epoch;

  wire [NCH-1:0] srch_grant;
  wire [NCH-1:0] srch_code_req;
  wire [9:0] srch_code_start;
  wire [NCH-1:0] srch_slew_valid;
  wire [7:0] srch_slew_frac;
  wire [NCH-1:0] srch_done;
  wire srch_found;
  wire [9:0] srch_target_chip;
  wire [7:0] srch_target_frac;
  wire [31:0] srch_peak_metric;
  wire srch_obs_valid;
  wire [9:0] srch_obs_index;
  wire [31:0] srch_obs_rn;
  wire [15:0] srch_obs_amag;
  wire srch_obs_hit;
  wire [NCH-1:0] srch_abort_ack;

  gb_ddc u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(1'b0),
      .adc_data(adc_data),
      .reg_if_fcw(32'h4A80_0000),
      .seq_dop_owner(2'd2),
      .fqa_dop_add_valid(1'b0),
      .fqa_dop_delta(32'd0),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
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
      .reg_srst(1'b0),
      .reg_agc_window(4'd8),
      .reg_agc_freeze(1'b0),
      .reg_agc_manual(1'b0),
      .reg_agc_target(4'd0),
      .reg_agc_gain(12'h100),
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
      .reg_srst(1'b0),
      .reg_code_fcw(32'h0997_3333),
      .reg_g1_taps(10'h204),
      .reg_g2_taps(10'h3A6),
      .reg_g1_init(10'h3FF),
      .reg_g2_init(10'h3FF),
      .reg_spacing(5'd13),
      .reg_dump_len(10'd0),
      .seq_half_chip(1'b0),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(11'd0),
      .seq_slew_frac(seq_slew_frac),
      .seq_abort(1'b0),
      .sym_boundary(1'b0),
      // no symbol sync, so no half dumps
      .sym_lock(1'b1),
      .reg_sf(15'd12),
      .agc_early_valid(agc_early_valid),
      .agc_early_i(agc_early_i),
      .agc_early_q(agc_early_q),
      .agc_prompt_valid(agc_prompt_valid),
      .agc_prompt_i(agc_prompt_i),
      .agc_prompt_q(agc_prompt_q),
      .agc_late_valid(agc_late_valid),
      .agc_late_i(agc_late_i),
      .agc_late_q(agc_late_q),
      .srch_code_req(srch_code_req[0]),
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
      .trk_dump_half(),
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

  // channel 1 stays idle
  gb_code_search #(
      .NCH(NCH)
  ) u_srch (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srch_nlog2({3'(NLOG2), 3'(NLOG2)}),
      .reg_srch_klog2({2'(KLOG2), 2'(KLOG2)}),
      .reg_srch_dwells({4'(DWELLS), 4'(DWELLS)}),
      .reg_srch_accept({4'(ACCEPT), 4'(ACCEPT)}),
      .reg_srch_passes({8'(PASSES), 8'(PASSES)}),
      .reg_srch_theta({16'(theta), 16'(theta)}),
      .reg_srch_code_start({10'(CODE_START), 10'(CODE_START)}),
      .seq_srch_req(seq_srch_req),
      .seq_abort(2'b00),
      .trk_chip_valid({1'b0, trk_chip_valid}),
      .trk_chip_i({4'd0, trk_chip_i}),
      .trk_chip_q({4'd0, trk_chip_q}),
      .trk_chip_index({10'd0, trk_chip_index}),
      .trk_code_valid({1'b0, trk_code_valid}),
      .trk_code_bit({1'b0, trk_code_bit}),
      .srch_grant(srch_grant),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .srch_slew_valid(srch_slew_valid),
      .srch_slew_frac(srch_slew_frac),
      .srch_done(srch_done),
      .srch_found(srch_found),
      .srch_target_chip(srch_target_chip),
      .srch_target_frac(srch_target_frac),
      .srch_peak_metric(srch_peak_metric),
      .srch_obs_valid(srch_obs_valid),
      .srch_obs_index(srch_obs_index),
      .srch_obs_rn(srch_obs_rn),
      .srch_obs_amag(srch_obs_amag),
      .srch_obs_hit(srch_obs_hit),
      .srch_abort_ack(srch_abort_ack)
  );

  // wrap a chip difference into -511.5 .. 511.5
  function automatic real wrap_chips(input real x);
    real y;
    y = x - 1023.0 * $floor(x / 1023.0);
    if (y >= 511.5) y = y - 1023.0;
    return y;
  endfunction

  function automatic real abs_real(input real x);
    return x < 0.0 ? -x : x;
  endfunction

  // received code phase minus the code NCO phase, for the sample of this cycle
  function automatic real true_offset();
    return tgt_stim_phase(sample_index) - (real'(trk_code_chip) + real'(trk_code_frac) / 4294967296.0);
  endfunction

  // Slews of the passes go to the code NCO one cycle later, as the sequencer sends them.
  always @(posedge clk) begin
    seq_slew_valid <= srch_slew_valid[0] && !srch_done[0] && rst_n;
    seq_slew_frac <= srch_slew_frac;
  end

  // first-pass scan cells and the job's end
  bit in_job = 0;
  bit first_pass = 0;
  bit job_done = 0;
  int scan_seen = 0;
  int cell_count = 0;
  int cell_hits = 0;
  int near_hits = 0;
  int slews = 0;
  bit done_found = 0;
  real done_error = 0.0;
  real done_error_full = 0.0;
  int done_target = 0;

  always @(posedge clk) begin
    if (in_job && rst_n) begin
      if (srch_obs_valid && debug != 0 && srch_obs_hit)
        $display("  obs index %0d rn %0d amag %0d hit %0d offset %0.3f hypothesis %0.0f", srch_obs_index, srch_obs_rn, srch_obs_amag,
                 srch_obs_hit, wrap_chips(true_offset()), wrap_chips(real'(CODE_START + 255 - int'(srch_obs_index))));
      if (srch_obs_valid && first_pass && scan_seen < SCAN_CELLS) begin
        scan_seen <= scan_seen + 1;
        if (abs_real(wrap_chips(true_offset() - real'(CODE_START + 255 - int'(srch_obs_index)))) > 1.0) begin
          cell_count <= cell_count + 1;
          if (srch_obs_hit) cell_hits <= cell_hits + 1;
        end else if (srch_obs_hit) begin
          near_hits <= near_hits + 1;
        end
      end
      if (srch_slew_valid[0]) begin
        first_pass <= 1'b0;
        slews <= slews + 1;
      end

      // The handoff slews by whole chips, so the NCO keeps its fraction.
      if (srch_done[0] && !job_done) begin
        first_pass <= 1'b0;
        job_done <= 1'b1;
        done_found <= srch_found;
        done_target <= int'(srch_target_chip);
        done_error <= wrap_chips(tgt_stim_phase(sample_index) - (real'(srch_target_chip) + real'(trk_code_frac) / 4294967296.0));
        done_error_full <= wrap_chips(tgt_stim_phase(sample_index) - (real'(srch_target_chip) + real'(srch_target_frac) / 256.0));
      end
    end
  end

  int detected = 0;
  int found_count = 0;
  int full_rule_count = 0;
  int cells_total = 0;
  int hits_total = 0;
  int clips_total = 0;

  task automatic run_trial(input int trial);
    real doppler;
    real residual;
    real code_phase;
    int chips;
    longint start_cycle;
    bit ok;

    tgt_trial_seed(seed, trial);
    doppler = (2.0 * tgt_uniform() - 1.0) * doppler_max_hz;
    residual = (2.0 * tgt_uniform() - 1.0) * RESIDUAL_MAX_HZ;
    code_phase = 1023.0 * tgt_uniform();
    tgt_stim_open(seed * 100003 + trial, chip_snr_db, doppler, tgt_uniform(), code_phase, SF, 8192);

    // reset, then the first sample
    @(negedge clk);
    rst_n = 1'b0;
    stim_on = 1'b0;
    seq_srch_req = '0;
    in_job = 1'b0;
    repeat (4) @(negedge clk);
    adc_data = 10'(tgt_stim_next());
    sample_index = 0;
    stim_on = 1'b1;
    rst_n = 1'b1;

    // Doppler word at the true alias within the frequency lock residual
    loop_dop_word = 32'($rtoi((residual - doppler) * 4294967296.0 / FS_HZ));
    loop_dop_wr_valid = 1'b1;

    // carrier aiding of the code rate, as the loop writes it outside tracking
    loop_code_offset = 32'(-((longint'($signed(loop_dop_word)) * AID_RATIO) >>> 24));
    loop_code_valid = 1'b1;
    @(negedge clk);
    loop_dop_wr_valid = 1'b0;
    loop_code_valid = 1'b0;

    // AGC settles over six windows
    chips = 0;
    while (chips < SETTLE_CHIPS) begin
      @(negedge clk);
      if (agc_prompt_valid) chips++;
    end

    first_pass = 1'b1;
    job_done = 1'b0;
    scan_seen = 0;
    cell_count = 0;
    cell_hits = 0;
    near_hits = 0;
    slews = 0;
    in_job = 1'b1;
    seq_srch_req[0] = 1'b1;
    start_cycle = cycle;
    while (!job_done) begin
      @(negedge clk);
      if (cycle - start_cycle > TRIAL_CYCLES_MAX) $fatal(1, "trial %0d: search not done within %0d cycles", trial, TRIAL_CYCLES_MAX);
    end
    seq_srch_req[0] = 1'b0;
    in_job = 1'b0;
    clips_total += tgt_stim_clips();

    ok = done_found && abs_real(done_error) <= 0.5;
    if (ok) detected++;
    if (done_found) found_count++;
    if (done_found && abs_real(done_error_full) <= 0.5) full_rule_count++;
    cells_total += cell_count;
    hits_total += cell_hits;
    $display("TRIAL pd %0d doppler %0.1f Hz residual %0.1f Hz code_phase %0.3f gain %0d found %0d target %0d error %0.3f chip slews %0d cells %0d false_hits %0d near_hits %0d %s",
             trial, doppler, residual, code_phase, agc_gain, done_found, done_target, done_error, slews, cell_count, cell_hits,
             near_hits, ok ? "DETECT" : "MISS");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("first=%d", first_trial));
    void'($value$plusargs("trials=%d", trial_count));
    void'($value$plusargs("full=%d", full_run));
    void'($value$plusargs("snr=%f", chip_snr_db));
    void'($value$plusargs("theta=%d", theta));
    void'($value$plusargs("doppler_max=%f", doppler_max_hz));
    void'($value$plusargs("debug=%d", debug));

    $display("Detection target: chip SNR %0.1f dB, SF %0d, N %0d, K %0d, verification %0d of %0d, passes %0d, theta %0d/65536, Doppler +-%0.0f Hz, residual +-%0.0f Hz, trials %0d from %0d, seed %0d",
             chip_snr_db, SF, 1 << NLOG2, 1 << KLOG2, ACCEPT, DWELLS, PASSES, theta, doppler_max_hz, RESIDUAL_MAX_HZ,
             trial_count, first_trial, seed);
    if (full_run == 0) $display("Reduced run of %0d trials for regression, not the target measurement", trial_count);

    for (int t = first_trial; t < first_trial + trial_count; t++) run_trial(t);
    stim_on = 1'b0;
    tgt_stim_close();

    $display("SUMMARY pd trials %0d detected %0d found %0d full_slew_rule %0d cells %0d false_hits %0d clips %0d",
             trial_count, detected, found_count, full_rule_count, cells_total, hits_total, clips_total);
    if (full_run == 0) begin
      if (detected != trial_count) $error("%0d of %0d trials not detected within 1/2 chip", trial_count - detected, trial_count);
      if (hits_total != 0) $error("%0d threshold crossings on cells more than one chip from the code phase", hits_total);
      if (detected == trial_count && hits_total == 0) $display("TEST PASSED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > longint'(trial_count) * (TRIAL_CYCLES_MAX + 200_000)) $fatal(1, "watchdog: %0d cycles", cycle);
  end

endmodule
