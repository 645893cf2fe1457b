// Frequency lock target: DDC, frequency acquisition and FFT on the model's ADC samples
`timescale 1ns/1ps

module tb_target_fll;

  import "DPI-C" function void tgt_trial_seed(input int seed, input int trial);
  import "DPI-C" function real tgt_uniform();
  import "DPI-C" function void tgt_stim_open(input int seed, input real chip_snr_db, input real doppler_hz,
                                             input real carrier_phase, input real code_phase, input int sf,
                                             input int symbol_count);
  import "DPI-C" function int tgt_stim_next();
  import "DPI-C" function int tgt_stim_clips();
  import "DPI-C" function void tgt_stim_close();

  localparam int NCH = 2;
  localparam real FS_HZ = 81.92e6;
  localparam real CARRIER_BIN_HZ = 156.25;
  localparam real DOPPLER_MAX_HZ = 800.0e3;
  localparam real LOCK_HZ = 156.0;
  localparam int UPDATE_LIMIT = 40;
  localparam int HOLD_UPDATES = 3;
  localparam longint UPDATE_CYCLES_MAX = 700_000;
  localparam longint TRIAL_CYCLES_MAX = UPDATE_CYCLES_MAX * (longint'(UPDATE_LIMIT) + longint'(HOLD_UPDATES) + 1);

  // run settings
  int seed = 1;
  int first_trial = 0;
  int trial_count = 3;
  int full_run = 0;
  real chip_snr_db = -10.0;
  int weight = 192;
  int lock_bound = 8;
  int peak_log2 = 6;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  longint trial_cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    trial_cycle <= rst_n ? trial_cycle + 1 : 0;
  end

  // ADC samples, sample 0 is present at the first edge with reset released
  reg stim_on = 1'b0;
  reg [9:0] adc_data = 10'd0;

  always @(posedge clk) begin
    if (stim_on && rst_n) adc_data <= 10'(tgt_stim_next());
  end

  // sequencer stand-in
  reg [NCH-1:0] seq_fll_req = '0;
  reg [1:0] seq_dop_owner = 2'd0;

  // design
  wire ddc_early_valid, ddc_prompt_valid, ddc_late_valid;
  wire [17:0] ddc_early_i, ddc_early_q, ddc_prompt_i, ddc_prompt_q, ddc_late_i, ddc_late_q;
  wire ddc_fq_valid;
  wire [15:0] ddc_fq_i, ddc_fq_q;
  wire [31:0] ddc_doppler_fcw;
  wire [63:0] ddc_dop_phase;

  wire fft_fll_grant;
  wire [0:0] fft_grant_chan;
  wire fft_weak_grant;
  wire fft_busy;
  wire fqa_release;
  wire fqa_wr_valid;
  wire [13:0] fqa_wr_addr;
  wire [31:0] fqa_wr_data;
  wire fqa_start;
  wire [3:0] fqa_log2n;
  wire fqa_scale_fixed;
  wire [13:0] fqa_sched;
  wire fqa_rd_valid;
  wire [13:0] fqa_rd_addr;
  wire fft_wr_ready;
  wire fft_done;
  wire [4:0] fft_exponent;
  wire fft_rd_ready;
  wire fft_rd_data_valid;
  wire [31:0] fft_rd_data;
  wire [NCH-1:0] fft_abort_ack;
  wire [NCH-1:0] fqa_dop_add_valid;
  wire [31:0] fqa_dop_delta;
  wire [NCH-1:0] fqa_upd_valid;
  wire fqa_upd_in_bound;
  wire [31:0] fqa_upd_estimate;
  wire [NCH-1:0] fqa_abort_ack;

  gb_ddc u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(1'b0),
      .adc_data(adc_data),
      .reg_if_fcw(32'h4A80_0000),
      .seq_dop_owner(seq_dop_owner),
      .fqa_dop_add_valid(fqa_dop_add_valid[0]),
      .fqa_dop_delta(fqa_dop_delta),
      .loop_dop_wr_valid(1'b0),
      .loop_dop_word(32'd0),
      .trk_early_stb(1'b0),
      .trk_prompt_stb(1'b0),
      .trk_late_stb(1'b0),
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

  gb_fft #(
      .NCH(NCH),
      .WEAK_EN(0)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(1'b0),
      .seq_abort(2'b00),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_weak_grant(fft_weak_grant),
      .fft_busy(fft_busy),
      .fqa_release(fqa_release),
      .fqa_wr_valid(fqa_wr_valid),
      .fqa_wr_addr(fqa_wr_addr),
      .fqa_wr_data(fqa_wr_data),
      .fqa_start(fqa_start),
      .fqa_log2n(fqa_log2n),
      .fqa_scale_fixed(fqa_scale_fixed),
      .fqa_sched(fqa_sched),
      .fqa_rd_valid(fqa_rd_valid),
      .fqa_rd_addr(fqa_rd_addr),
      .weak_release(1'b0),
      .weak_wr_valid(1'b0),
      .weak_wr_addr(14'd0),
      .weak_wr_data(32'd0),
      .weak_start(1'b0),
      .weak_log2n(4'd7),
      .weak_base(14'd0),
      .weak_scale_fixed(1'b1),
      .weak_sched(14'd0),
      .weak_rd_valid(1'b0),
      .weak_rd_addr(14'd0),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fft_abort_ack(fft_abort_ack)
  );

  // channel 1 never captures, so its frequency port stays idle
  gb_freq_acq #(
      .NCH(NCH)
  ) u_fqa (
      .clk(clk),
      .rst_n(rst_n),
      .reg_fll_weight({9'd256, 9'(weight)}),
      .reg_fll_lock_bound({8'd8, 8'(lock_bound)}),
      .reg_fll_peak_log2({3'd6, 3'(peak_log2)}),
      .seq_abort(2'b00),
      .ddc_fq_valid({1'b0, ddc_fq_valid}),
      .ddc_fq_i({16'd0, ddc_fq_i}),
      .ddc_fq_q({16'd0, ddc_fq_q}),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fqa_release(fqa_release),
      .fqa_wr_valid(fqa_wr_valid),
      .fqa_wr_addr(fqa_wr_addr),
      .fqa_wr_data(fqa_wr_data),
      .fqa_start(fqa_start),
      .fqa_log2n(fqa_log2n),
      .fqa_scale_fixed(fqa_scale_fixed),
      .fqa_sched(fqa_sched),
      .fqa_rd_valid(fqa_rd_valid),
      .fqa_rd_addr(fqa_rd_addr),
      .fqa_dop_add_valid(fqa_dop_add_valid),
      .fqa_dop_delta(fqa_dop_delta),
      .fqa_upd_valid(fqa_upd_valid),
      .fqa_upd_in_bound(fqa_upd_in_bound),
      .fqa_upd_estimate(fqa_upd_estimate),
      .fqa_abort_ack(fqa_abort_ack)
  );

  // Doppler of a trial: the extremes, half-bin boundaries and uniform draws
  function automatic real trial_doppler(input int trial);
    real draw;
    int bin;
    draw = tgt_uniform();
    case (trial % 8)
      0: return DOPPLER_MAX_HZ;
      1: return -DOPPLER_MAX_HZ;
      2: return (DOPPLER_MAX_HZ / CARRIER_BIN_HZ - 0.5) * CARRIER_BIN_HZ;
      3: return -(DOPPLER_MAX_HZ / CARRIER_BIN_HZ - 0.5) * CARRIER_BIN_HZ;
      4: begin
        bin = int'($floor(draw * 10240.0)) - 5120;
        return (real'(bin) + 0.5) * CARRIER_BIN_HZ;
      end
      default: return (2.0 * draw - 1.0) * DOPPLER_MAX_HZ;
    endcase
  endfunction

  // The Doppler word carries the alias, which is minus the RF Doppler.
  function automatic real word_error_hz(input real doppler_hz);
    return real'($signed(ddc_doppler_fcw)) * FS_HZ / 4294967296.0 + doppler_hz;
  endfunction

  int passed = 0;
  int failed = 0;
  int lock_updates_max = 0;
  int lock_updates_sum = 0;
  real settled_error_max = 0.0;
  int clips_total = 0;

  task automatic run_trial(input int trial);
    real doppler;
    real error_hz;
    real abs_error;
    real start_error;
    int updates;
    int entered;
    int excursions;
    longint wait_start;
    bit ok;
    real worst_held;

    tgt_trial_seed(seed, trial);
    doppler = trial_doppler(trial);
    tgt_stim_open(seed * 100003 + trial, chip_snr_db, doppler, tgt_uniform(), 1023.0 * tgt_uniform(), 12, 8192);

    // reset, then the first sample
    rst_n = 1'b0;
    stim_on = 1'b0;
    seq_fll_req = '0;
    seq_dop_owner = 2'd0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    adc_data = 10'(tgt_stim_next());
    stim_on = 1'b1;
    rst_n = 1'b1;
    seq_dop_owner = 2'd1;
    seq_fll_req[0] = 1'b1;

    start_error = doppler;
    updates = 0;
    entered = 0;
    excursions = 0;
    worst_held = 0.0;
    ok = 0;
    while (updates < UPDATE_LIMIT || (entered != 0 && updates < entered + HOLD_UPDATES)) begin
      wait_start = cycle;
      do begin
        @(posedge clk);
        if (cycle - wait_start > UPDATE_CYCLES_MAX) $fatal(1, "trial %0d: no frequency update within %0d cycles", trial, UPDATE_CYCLES_MAX);
      end while (!fqa_upd_valid[0]);
      updates++;
      error_hz = word_error_hz(doppler);
      abs_error = error_hz < 0.0 ? -error_hz : error_hz;
      if (full_run == 0) $display("  trial %0d update %0d error %0.2f Hz in_bound %0d", trial, updates, error_hz, fqa_upd_in_bound);
      if (abs_error <= LOCK_HZ) begin
        if (entered == 0 && updates <= UPDATE_LIMIT) entered = updates;
        if (entered != 0 && abs_error > worst_held) worst_held = abs_error;
      end else if (entered != 0) begin
        excursions++;
        entered = 0;
        worst_held = 0.0;
      end
      if (entered != 0 && updates >= entered + HOLD_UPDATES) begin
        ok = 1;
        break;
      end
    end
    seq_fll_req[0] = 1'b0;
    clips_total += tgt_stim_clips();

    if (ok) begin
      passed++;
      lock_updates_sum += entered;
      if (entered > lock_updates_max) lock_updates_max = entered;
      if (worst_held > settled_error_max) settled_error_max = worst_held;
    end else begin
      failed++;
    end
    $display("TRIAL fll %0d doppler %0.3f Hz start_error %0.1f Hz lock_update %0d final_error %0.2f Hz excursions %0d %s",
             trial, doppler, start_error, entered, error_hz, excursions, ok ? "PASS" : "FAIL");
    if (!ok) $error("trial %0d: frequency error not held inside +-%0.0f Hz within %0d updates", trial, LOCK_HZ, UPDATE_LIMIT);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("first=%d", first_trial));
    void'($value$plusargs("trials=%d", trial_count));
    void'($value$plusargs("full=%d", full_run));
    void'($value$plusargs("snr=%f", chip_snr_db));
    void'($value$plusargs("peak_log2=%d", peak_log2));

    $display("FLL target: chip SNR %0.1f dB, weight %0d/256, Doppler +-%0.0f Hz, limit %0d updates, lock +-%0.0f Hz held for %0d more updates, peak test 2^%0d, trials %0d from %0d, seed %0d",
             chip_snr_db, weight, DOPPLER_MAX_HZ, UPDATE_LIMIT, LOCK_HZ, HOLD_UPDATES, peak_log2, trial_count, first_trial, seed);
    if (full_run == 0) $display("Reduced run of %0d trials for regression, not the target measurement", trial_count);

    for (int t = first_trial; t < first_trial + trial_count; t++) run_trial(t);
    stim_on = 1'b0;
    tgt_stim_close();

    $display("SUMMARY fll trials %0d passed %0d failed %0d lock_updates_max %0d lock_updates_sum %0d settled_error_max_hz %0.2f clips %0d",
             trial_count, passed, failed, lock_updates_max, lock_updates_sum, settled_error_max, clips_total);
    if (failed == 0) $display("TEST PASSED");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > longint'(trial_count) * (TRIAL_CYCLES_MAX + 100)) $fatal(1, "watchdog: %0d cycles", cycle);
  end

endmodule
