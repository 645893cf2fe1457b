// Frequency acquisition with the FFT engine: tones on the 5.12 Msps ports
`timescale 1ns / 1ps

module tb_freq_acq;

  import "DPI-C" function void fqa_set_tone(
    input int  chan,
    input real carrier_hz,
    input real amp,
    input real noise,
    input int  seed
  );
  import "DPI-C" function int fqa_sample_i(
    input int chan,
    input int n
  );
  import "DPI-C" function int fqa_sample_q(
    input int chan,
    input int n
  );
  import "DPI-C" function void fqa_cap_reset();
  import "DPI-C" function void fqa_cap_push(
    input int i,
    input int q
  );
  import "DPI-C" function int fqa_cap_count();
  import "DPI-C" function void fqa_cap_expect(
    input int weight,
    input int bound,
    input int peak_log2
  );
  import "DPI-C" function int fqa_exp_accepted();
  import "DPI-C" function int fqa_exp_delta();
  import "DPI-C" function int fqa_exp_estimate();
  import "DPI-C" function int fqa_exp_in_bound();
  import "DPI-C" function int fqa_exp_peak();

  localparam int NCH = 2;
  localparam int WATCHDOG = 10_000_000;
  localparam real BIN_HZ = 156.25;
  localparam real LSB_PER_BIN = 8192.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  // stimulus
  reg [NCH-1:0] seq_fll_req = '0;
  reg [NCH-1:0] seq_abort = '0;
  reg [NCH*9-1:0] reg_fll_weight = {9'd256, 9'd192};
  reg [NCH*8-1:0] reg_fll_lock_bound = {8'd8, 8'd8};
  reg [NCH*3-1:0] reg_fll_peak_log2 = {3'd0, 3'd0};
  reg [NCH-1:0] ddc_fq_valid = '0;
  reg [NCH*16-1:0] ddc_fq_i = '0;
  reg [NCH*16-1:0] ddc_fq_q = '0;
  int sample_index[NCH];
  reg [3:0] phase = 4'd0;

  always @(posedge clk) begin
    phase <= phase + 1'b1;
    for (int c = 0; c < NCH; c++) begin
      if (phase == 4'(c * 8)) begin
        ddc_fq_valid[c] <= 1'b1;
        ddc_fq_i[c*16+:16] <= 16'(fqa_sample_i(c, sample_index[c]));
        ddc_fq_q[c*16+:16] <= 16'(fqa_sample_q(c, sample_index[c]));
        sample_index[c] <= sample_index[c] + 1;
      end else begin
        ddc_fq_valid[c] <= 1'b0;
      end
    end
  end

  // design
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
  wire fqa_illegal;
  wire [NCH-1:0] fqa_fault;

  gb_fft #(
      .NCH(NCH),
      .WEAK_EN(1)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(1'b0),
      .seq_abort(seq_abort),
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

  gb_freq_acq #(
      .NCH(NCH)
  ) u_fqa (
      .clk(clk),
      .rst_n(rst_n),
      .reg_fll_weight(reg_fll_weight),
      .reg_fll_lock_bound(reg_fll_lock_bound),
      .reg_fll_peak_log2(reg_fll_peak_log2),
      .seq_abort(seq_abort),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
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
      .fqa_abort_ack(fqa_abort_ack),
      .fqa_illegal(fqa_illegal),
      .fqa_fault(fqa_fault)
  );

  // capture of the next 16,384 valid samples after the grant
  reg cap_on = 1'b0;
  int cap_chan = 0;

  always @(posedge clk) begin
    if (cap_on && ddc_fq_valid[cap_chan] && fqa_cap_count() < 16384) begin
      fqa_cap_push(int'($signed(ddc_fq_i[cap_chan*16+:16])), int'($signed(ddc_fq_q[cap_chan*16+:16]
                   )));
    end
    if (fft_fll_grant && !seq_abort[fft_grant_chan]) begin
      cap_on   <= 1'b1;
      cap_chan <= int'(fft_grant_chan);
      fqa_cap_reset();
    end
  end

  // results
  int got_delta;
  int got_estimate;
  int got_in_bound;
  int upd_count[NCH];
  int dop_count[NCH];
  reg [NCH-1:0] dop_seen = '0;
  int got_step;

  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      if (fqa_dop_add_valid[c]) begin
        got_delta <= $signed(fqa_dop_delta);
        dop_count[c] <= dop_count[c] + 1;
      end
      if (fqa_upd_valid[c]) begin
        got_step <= int'(dop_seen[c]);
        if (!fqa_release) begin
          $error("channel %0d: report without release", c);
          errors++;
        end
        upd_count[c] <= upd_count[c] + 1;
        got_estimate <= $signed(fqa_upd_estimate);
        got_in_bound <= int'(fqa_upd_in_bound);
      end
    end
    dop_seen <= fqa_dop_add_valid;
  end

  // one FLL update on a channel, checked against the model and the true offset
  task automatic run_update(input int chan, input real carrier_hz, input real amp, input real noise,
                            input int weight, input int bound, input int peak_log2 = 0);
    int  count_was;
    real truth;
    real est_bins;
    fqa_set_tone(chan, carrier_hz, amp, noise, 11 + chan);
    reg_fll_weight[chan*9+:9] = 9'(weight);
    reg_fll_lock_bound[chan*8+:8] = 8'(bound);
    reg_fll_peak_log2[chan*3+:3] = 3'(peak_log2);
    count_was = upd_count[chan];
    @(posedge clk);
    seq_fll_req[chan] <= 1'b1;
    while (upd_count[chan] == count_was) begin
      @(posedge clk);
      if (fqa_upd_valid[chan]) seq_fll_req[chan] <= 1'b0;
    end
    @(posedge clk);
    fqa_cap_expect(weight, bound, peak_log2);
    truth = carrier_hz / BIN_HZ;
    est_bins = real'(got_estimate) / LSB_PER_BIN;
    $display(
        "channel %0d tone %0.3f Hz (%0.3f bins): peak %0d estimate %0d (%0.4f bins) step %0d in bound %0d",
        chan, carrier_hz, truth, fqa_exp_peak(), got_estimate, est_bins, got_delta, got_in_bound);
    // a rejected update sends no step, so got_delta keeps the last one
    if (got_step != fqa_exp_accepted()) begin
      $error("channel %0d: Doppler step sent %0d, model accepts %0d (L = %0d)", chan, got_step, fqa_exp_accepted(),
             peak_log2);
      errors++;
    end
    if (fqa_exp_accepted() && got_delta != fqa_exp_delta() || got_estimate != fqa_exp_estimate() ||
        got_in_bound != fqa_exp_in_bound()) begin
      $error("channel %0d: step %0d estimate %0d in bound %0d, model %0d %0d %0d", chan, got_delta,
             got_estimate, got_in_bound, fqa_exp_delta(), fqa_exp_estimate(), fqa_exp_in_bound());
      errors++;
    end
    if (amp > 0.0 && (est_bins - truth > 0.05 || truth - est_bins > 0.05)) begin
      $error("channel %0d: estimate %0.4f bins, tone at %0.4f bins", chan, est_bins, truth);
      errors++;
    end
  endtask

  // Upsets are written into the state register between two clock edges, so
  // the illegal value holds for one cycle. Outside those cycles the check
  // must stay quiet.
  bit upset_window = 0;
  int illegal_seen = 0;

  always @(posedge clk) begin
    if (rst_n && fqa_illegal) begin
      illegal_seen <= illegal_seen + 1;
      if (!upset_window) begin
        $error("illegal state reported with no upset");
        errors++;
      end
    end
  end

  task automatic flip_state(input string name, input int bit_index);
    int chan;
    @(negedge clk);
    chan = u_fqa.fqa_chan;
    upset_window = 1;
    u_fqa.fqa_state[bit_index] = ~u_fqa.fqa_state[bit_index];
    #1;
    if (fqa_illegal !== 1'b1 || fqa_fault !== (2'b01 << chan)) begin
      $error("%s: illegal %b fault %b, expected 1 and %b", name, fqa_illegal, fqa_fault,
             2'b01 << chan);
      errors++;
    end
    @(posedge clk);
    #1;
    if (fqa_illegal !== 1'b0 || u_fqa.fqa_state !== 3'd0) begin
      $error("%s: not idle a cycle after the check", name);
      errors++;
    end
    upset_window = 0;
  endtask

  // an upset in the middle of a capture or a transform: the channel's
  // sequencer then aborts, which frees the FFT engine
  task automatic upset_job(input string name, input int bit_index, input int chan, input int wait_for,
                           input bit in_transform);
    int ups;
    int dops;
    int waited;
    ups  = upd_count[chan];
    dops = dop_count[chan];
    fqa_set_tone(chan, 1000.0, 8000.0, 0.0, 5);
    @(posedge clk);
    seq_fll_req[chan] <= 1'b1;
    while (!(fft_fll_grant && fft_grant_chan == chan)) @(posedge clk);
    seq_fll_req[chan] <= 1'b0;
    if (in_transform) begin
      while (!fqa_start) @(posedge clk);
      repeat (wait_for) @(posedge clk);
    end else begin
      waited = 0;
      while (waited < wait_for) begin
        @(posedge clk);
        if (fqa_wr_valid) waited++;
      end
    end
    flip_state(name, bit_index);
    seq_abort[chan] <= 1'b1;
    repeat (20) @(posedge clk);
    if (fft_busy) begin
      $error("channel %0d: memory still held after the abort that followed the upset", chan);
      errors++;
    end
    seq_abort[chan] <= 1'b0;
    repeat (1000) @(posedge clk);
    if (upd_count[chan] != ups || dop_count[chan] != dops) begin
      $error("channel %0d: update after the upset", chan);
      errors++;
    end
  endtask

  // An upset of the step counter of a shared multiplier: cap_step from rest
  // to 4 between two samples of a capture, or a second probe bit in the
  // middle of a test of the fraction search, away from the probe's own step.
  // The sequencer's abort follows, as after a state upset.
  task automatic upset_step(input string name, input int chan, input bit in_search);
    int ups;
    int dops;
    ups  = upd_count[chan];
    dops = dop_count[chan];
    fqa_set_tone(chan, 1000.0, 8000.0, 0.0, 5);
    @(posedge clk);
    seq_fll_req[chan] <= 1'b1;
    while (!(fft_fll_grant && fft_grant_chan == chan)) @(posedge clk);
    seq_fll_req[chan] <= 1'b0;
    if (in_search) begin
      @(negedge clk);
      while (!(u_fqa.fqa_state == 3'd5 && u_fqa.it_stage == 2'd1 && u_fqa.it_probe == 6'd8 &&
               u_fqa.it_phase == 3'd3)) @(negedge clk);
    end else begin
      repeat (2000 + $urandom_range(0, 2000)) @(posedge clk);
      @(negedge clk);
      while (u_fqa.cap_step != 3'd0 || u_fqa.cap_valid_s2) @(negedge clk);
    end
    upset_window = 1;
    if (in_search) u_fqa.it_probe[0] = ~u_fqa.it_probe[0];
    else u_fqa.cap_step[2] = ~u_fqa.cap_step[2];
    #1;
    if (fqa_illegal !== 1'b1 || fqa_fault !== (2'b01 << chan) || fqa_wr_valid || fqa_rd_valid) begin
      $error("%s: illegal %b fault %b write %b read %b, expected 1, %b and no access", name, fqa_illegal,
             fqa_fault, fqa_wr_valid, fqa_rd_valid, 2'b01 << chan);
      errors++;
    end
    @(posedge clk);
    #1;
    if (fqa_illegal !== 1'b0 || u_fqa.fqa_state !== 3'd0) begin
      $error("%s: not idle a cycle after the check", name);
      errors++;
    end
    upset_window = 0;
    seq_abort[chan] <= 1'b1;
    repeat (20) @(posedge clk);
    if (fft_busy) begin
      $error("channel %0d: memory still held after the abort that followed the upset", chan);
      errors++;
    end
    seq_abort[chan] <= 1'b0;
    repeat (1000) @(posedge clk);
    if (upd_count[chan] != ups || dop_count[chan] != dops) begin
      $error("channel %0d: update after the upset", chan);
      errors++;
    end
  endtask

  // abort while channel's job runs, checked for a clean release and no update
  task automatic abort_job(input int chan, input int wait_writes, input bit in_transform);
    int ups;
    int dops;
    int waited;
    ups  = upd_count[chan];
    dops = dop_count[chan];
    fqa_set_tone(chan, 1000.0, 8000.0, 0.0, 5);
    @(posedge clk);
    seq_fll_req[chan] <= 1'b1;
    while (!(fft_fll_grant && fft_grant_chan == chan)) @(posedge clk);
    seq_fll_req[chan] <= 1'b0;
    if (in_transform) begin
      while (!fqa_start) @(posedge clk);
      repeat (wait_writes) @(posedge clk);
    end else begin
      waited = 0;
      while (waited < wait_writes) begin
        @(posedge clk);
        if (fqa_wr_valid) waited++;
      end
    end
    seq_abort[chan] <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!fft_abort_ack[chan] || !fqa_abort_ack[chan]) begin
      $error("channel %0d: abort not acknowledged in one cycle", chan);
      errors++;
    end
    if (fft_busy) begin
      $error("channel %0d: memory still held after abort", chan);
      errors++;
    end
    repeat (20) @(posedge clk);
    seq_abort[chan] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (fft_abort_ack[chan] || fqa_abort_ack[chan]) begin
      $error("channel %0d: acknowledge held after abort fell", chan);
      errors++;
    end
    repeat (300000) begin
      @(posedge clk);
      if (fft_done || fqa_wr_valid) begin
        $error("channel %0d: activity after abort", chan);
        errors++;
      end
    end
    if (upd_count[chan] != ups || dop_count[chan] != dops) begin
      $error("channel %0d: update after abort", chan);
      errors++;
    end
    $display("channel %0d: abort %s handled", chan, in_transform ? "in transform" : "in capture");
  endtask

  initial begin
    for (int c = 0; c < NCH; c++) begin
      sample_index[c] = 0;
      upd_count[c] = 0;
      dop_count[c] = 0;
      fqa_set_tone(c, 0.0, 0.0, 0.0, 1);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // exact bin, positive, then the documented example
    run_update(0, 3.0 * BIN_HZ, 8000.0, 0.0, 192, 8);
    if (got_estimate != 24576 || got_delta != 18432 || got_in_bound != 0) begin
      $error("specification example: estimate %0d step %0d", got_estimate, got_delta);
      errors++;
    end

    // half-bin offset, negative, on channel 1
    run_update(1, -19.5 * BIN_HZ, 8000.0, 0.0, 256, 8);

    // small offset with noise, inside the lock bound
    run_update(0, 0.3 * BIN_HZ, 6000.0, 1500.0, 192, 8);
    if (got_in_bound != 1) begin
      $error("0.3 bin offset not in bound");
      errors++;
    end

    // large offset with noise
    run_update(1, 700000.0, 6000.0, 3000.0, 128, 8);

    // peak test at the reset L = 6: a clear tone passes, noise alone is
    // rejected and still reports, out of bound
    run_update(0, 41.25 * BIN_HZ, 6000.0, 1500.0, 192, 8, 6);
    if (!fqa_exp_accepted()) begin
      $error("tone rejected by the peak test at L = 6");
      errors++;
    end
    run_update(1, 0.0, 0.0, 3000.0, 192, 255, 6);
    if (fqa_exp_accepted() || got_step || got_in_bound) begin
      $error("noise alone passed the peak test at L = 6 (step %0d, in bound %0d)", got_step, got_in_bound);
      errors++;
    end

    // aborts in capture and in transform
    abort_job(1, 5000, 1'b0);
    abort_job(0, 1000, 1'b1);

    // upsets between jobs and in a capture, each followed by a checked update
    flip_state("idle to search", 2);
    run_update(1, 5.25 * BIN_HZ, 8000.0, 0.0, 192, 8);
    flip_state("idle to start", 1);
    run_update(0, -7.5 * BIN_HZ, 8000.0, 0.0, 192, 8);
    upset_job("capture to transform", 1, 1, 3000 + $urandom_range(0, 9000), 1'b0);
    run_update(1, 12.0 * BIN_HZ, 8000.0, 0.0, 192, 8);
    upset_job("transform to report", 2, 0, 1000 + $urandom_range(0, 200000), 1'b1);
    run_update(0, 2.25 * BIN_HZ, 8000.0, 0.0, 192, 8);
    upset_step("capture step to 4", 1, 1'b0);
    run_update(1, -3.75 * BIN_HZ, 8000.0, 0.0, 192, 8);
    upset_step("second probe bit", 0, 1'b1);
    run_update(0, 9.5 * BIN_HZ, 8000.0, 0.0, 192, 8);
    if (illegal_seen != 6) begin
      $error("%0d illegal states reported, 6 upsets injected", illegal_seen);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
