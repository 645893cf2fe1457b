// Code search against the model's direct N-segment sums
`timescale 1ns/1ps

module tb_srch;

  import "DPI-C" function void gb_srchm_start(input int nlog2, input int klog2, input int dwells,
                                              input int accept, input int passes, input int theta,
                                              input int code_start, input int taps, input int init);
  import "DPI-C" function int gb_srchm_chip(input int code_i, input int code_q, input int index);
  import "DPI-C" function int gb_srchm_obs_pop(output int index, output longint rn, output int amag,
                                               output int hit);
  import "DPI-C" function int gb_srchm_found();
  import "DPI-C" function int gb_srchm_target();
  import "DPI-C" function longint gb_srchm_peak();
  import "DPI-C" function int gb_srchm_pass();
  import "DPI-C" function int gb_code_chip(input int taps, input int init, input int index);
  import "DPI-C" function void gb_dpi_seed(input int seed);
  import "DPI-C" function real gb_dpi_gauss();

  localparam int NCH = 2;
  localparam int WATCHDOG = 3000000;
  localparam int TAPS = 32'h03A6_0204;
  localparam int INIT = 32'h03FF_03FF;

  // chip contents
  localparam int MODE_RANDOM = 0;
  localparam int MODE_PLANT = 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg [NCH*3-1:0] reg_srch_nlog2 = '0;
  reg [NCH*2-1:0] reg_srch_klog2 = '0;
  reg [NCH*4-1:0] reg_srch_dwells = '0;
  reg [NCH*4-1:0] reg_srch_accept = '0;
  reg [NCH*8-1:0] reg_srch_passes = '0;
  reg [NCH*16-1:0] reg_srch_theta = '0;
  reg [NCH*10-1:0] reg_srch_code_start = '0;
  reg [NCH-1:0] seq_srch_req = '0;
  reg [NCH-1:0] seq_abort = '0;
  reg [NCH-1:0] trk_chip_valid = '0;
  reg [NCH*4-1:0] trk_chip_i = '0;
  reg [NCH*4-1:0] trk_chip_q = '0;
  reg [NCH*10-1:0] trk_chip_index = '0;
  reg [NCH-1:0] trk_code_valid = '0;
  reg [NCH-1:0] trk_code_bit = '0;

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

  gb_code_search #(.NCH(NCH)) dut (
    .clk(clk), .rst_n(rst_n),
    .reg_srch_nlog2(reg_srch_nlog2), .reg_srch_klog2(reg_srch_klog2),
    .reg_srch_dwells(reg_srch_dwells), .reg_srch_accept(reg_srch_accept),
    .reg_srch_passes(reg_srch_passes), .reg_srch_theta(reg_srch_theta),
    .reg_srch_code_start(reg_srch_code_start),
    .seq_srch_req(seq_srch_req), .seq_abort(seq_abort),
    .trk_chip_valid(trk_chip_valid), .trk_chip_i(trk_chip_i), .trk_chip_q(trk_chip_q),
    .trk_chip_index(trk_chip_index), .trk_code_valid(trk_code_valid), .trk_code_bit(trk_code_bit),
    .srch_grant(srch_grant), .srch_code_req(srch_code_req), .srch_code_start(srch_code_start),
    .srch_slew_valid(srch_slew_valid), .srch_slew_frac(srch_slew_frac), .srch_done(srch_done),
    .srch_found(srch_found), .srch_target_chip(srch_target_chip), .srch_target_frac(srch_target_frac),
    .srch_peak_metric(srch_peak_metric), .srch_obs_valid(srch_obs_valid),
    .srch_obs_index(srch_obs_index), .srch_obs_rn(srch_obs_rn), .srch_obs_amag(srch_obs_amag),
    .srch_obs_hit(srch_obs_hit), .srch_abort_ack(srch_abort_ack)
  );

  longint cycle = 0;
  int errors = 0;
  int jobs = 0;
  int obs_checked = 0;
  int job_obs = 0;
  int first_hit_lag = -1;     // claimed minus received code chip at the job's first hit

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $error("%s", msg);
    if (errors > 200) $fatal(1, "too many errors");
  endfunction

  // per-channel chip source: the local NCO at 3.069 Mcps gives 26 or 27 cycles
  int chip_acc [NCH];
  int chip_count [NCH];
  int local_chip [NCH];
  int phase_off [NCH];          // received minus local phase, 1/256 chip
  int mode [NCH];
  real amplitude [NCH];
  real noise [NCH];
  int sf [NCH];
  int m0 [NCH];
  bit alt_data [NCH];
  real echo_amplitude [NCH];    // a second copy of the code, echo_lead chips ahead
  int echo_lead [NCH];
  int echo_chips [NCH];         // served chips after the code load that still carry it
  bit nco_slew [NCH];           // a slew also moves the next chip strobe forward

  // job under test
  int served = -1;
  bit job_active = 0;
  bit model_active = 0;
  int code_left = 0;
  int code_start_seen = 0;
  bit code_wait_chip = 0;
  int code_reqs = 0;
  longint action_cycle = -1;
  int action_kind = 0;
  bit action_seen = 0;
  bit done_seen = 0;
  bit want_truth = 0;
  int truth_chip = -1;
  int job_nlog2, job_klog2, job_dwells, job_accept, job_passes, job_theta, job_start;
  int slews = 0;
  int job_result_found = 0;
  int job_result_target = 0;

  function automatic int code_sign(input int rx_chip);
    int m;
    m = ((rx_chip % 1023) + 1023) % 1023;
    return gb_code_chip(TAPS, INIT, m) ? -1 : 1;
  endfunction

  function automatic int data_sign(input int c, input int rx_chip);
    int k;
    if (!alt_data[c]) return 1;
    k = (rx_chip - m0[c]) >= 0 ? (rx_chip - m0[c]) / sf[c] : -1;
    return (k & 1) ? -1 : 1;
  endfunction

  // nearest odd level, as a 4-bit code
  function automatic int quant(input real x);
    int v;
    v = $floor(x / 2.0);
    if (v > 7) v = 7;
    if (v < -8) v = -8;
    return v & 15;
  endfunction

  // drive one chip of channel c in the next cycle
  task automatic make_chip(input int c);
    int ci, cq, idx, rho, r, fr, act;
    real s, xi, xq;
    idx = local_chip[c] % 1023;
    if (mode[c] == MODE_RANDOM) begin
      ci = $urandom_range(0, 15);
      cq = $urandom_range(0, 15);
    end else begin
      rho = local_chip[c] * 256 + phase_off[c];
      r = rho >>> 8;
      fr = rho & 255;
      s = amplitude[c] * ((256 - fr) * data_sign(c, r) * code_sign(r) + fr * data_sign(c, r + 1) * code_sign(r + 1)) / 256.0;
      if (echo_chips[c] > 0)
        s += echo_amplitude[c] * ((256 - fr) * data_sign(c, r + echo_lead[c]) * code_sign(r + echo_lead[c]) +
                                  fr * data_sign(c, r + 1 + echo_lead[c]) * code_sign(r + 1 + echo_lead[c])) / 256.0;
      xi = s + noise[c] * gb_dpi_gauss();
      xq = s + noise[c] * gb_dpi_gauss();
      ci = quant(xi);
      cq = quant(xq);
    end
    if (want_truth && c == served) begin
      truth_chip = ((((local_chip[c] * 256 + phase_off[c]) >>> 8) % 1023) + 1023) % 1023;
      want_truth = 0;
    end
    trk_chip_valid[c] <= 1'b1;
    trk_chip_i[c*4 +: 4] <= ci[3:0];
    trk_chip_q[c*4 +: 4] <= cq[3:0];
    trk_chip_index[c*10 +: 10] <= idx[9:0];
    if (c == served && model_active) begin
      if (echo_chips[c] > 0) echo_chips[c]--;
      act = gb_srchm_chip(ci, cq, idx);
      if (act != 0) begin
        action_cycle = cycle + 1;
        action_kind = act;
      end
    end
    local_chip[c]++;
  endtask

  // the whole testbench steps on the rising edge
  always @(posedge clk) begin
    int oi, oa, oh;
    longint orn;
    cycle <= cycle + 1;
    trk_chip_valid <= '0;
    trk_code_valid <= '0;

    if (rst_n) begin
      // observations
      if (srch_obs_valid) begin
        if (!model_active || !gb_srchm_obs_pop(oi, orn, oa, oh)) begin
          fail($sformatf("cycle %0d: observation %0d not expected", cycle, srch_obs_index));
        end else begin
          obs_checked++;
          job_obs++;
          if (srch_obs_hit && first_hit_lag < 0) first_hit_lag = claim_lag(srch_obs_index);
          if (srch_obs_index !== oi[9:0] || srch_obs_rn !== orn[31:0] || srch_obs_amag !== oa[15:0] ||
              srch_obs_hit !== oh[0])
            fail($sformatf("job %0d pass %0d: obs index %0d rn %0d A %0d hit %0d, model index %0d rn %0d A %0d hit %0d",
                           jobs, gb_srchm_pass(), srch_obs_index, srch_obs_rn, srch_obs_amag, srch_obs_hit,
                           oi, orn, oa, oh));
        end
      end

      // slews and done in the strobe cycle of chip h_d + 2
      for (int c = 0; c < NCH; c++) begin
        if (srch_slew_valid[c]) begin
          if (c != served || cycle != action_cycle || action_kind != 1)
            fail($sformatf("cycle %0d: slew on channel %0d, model expects kind %0d at %0d", cycle, c, action_kind, action_cycle));
          if (srch_slew_frac !== 8'(256 >> job_klog2))
            fail($sformatf("slew fraction %0d, expected %0d", srch_slew_frac, 256 >> job_klog2));
          phase_off[c] -= srch_slew_frac;
          // The code NCO jumps ahead by the slew, so its next chip ends early.
          if (nco_slew[c]) chip_acc[c] += 320 * srch_slew_frac;
          action_seen = 1;
          slews++;
        end
        if (srch_done[c]) begin
          if (c != served || cycle != action_cycle || action_kind != 2)
            fail($sformatf("cycle %0d: done on channel %0d, model expects kind %0d at %0d", cycle, c, action_kind, action_cycle));
          if (srch_found !== gb_srchm_found()[0])
            fail($sformatf("found %0d, model %0d", srch_found, gb_srchm_found()));
          if (srch_target_chip !== gb_srchm_target() || srch_target_frac !== 8'd0)
            fail($sformatf("target %0d.%0d, model %0d", srch_target_chip, srch_target_frac, gb_srchm_target()));
          if (gb_srchm_found() && srch_peak_metric !== gb_srchm_peak())
            fail($sformatf("peak metric %0d, model %0d", srch_peak_metric, gb_srchm_peak()));
          if (gb_srchm_obs_pop(oi, orn, oa, oh))
            fail("observations still owed at done");
          action_seen = 1;
          job_result_found = srch_found;
          job_result_target = srch_target_chip;
          done_seen = 1;
          want_truth = 1;
          seq_srch_req[c] <= 1'b0;
        end
      end
      if (action_cycle >= 0 && cycle > action_cycle) begin
        if (!action_seen)
          fail($sformatf("cycle %0d: action %0d due at %0d did not come", cycle, action_kind, action_cycle));
        action_cycle = -1;
        action_seen = 0;
      end

      // local code load
      for (int c = 0; c < NCH; c++) begin
        if (srch_code_req[c]) begin
          code_reqs++;
          if (c != served) fail($sformatf("code request on channel %0d", c));
          if (srch_code_start !== job_start[9:0])
            fail($sformatf("code start %0d, latched %0d", srch_code_start, job_start));
          code_start_seen = srch_code_start;
          code_wait_chip = 1;
        end
      end
      if (code_left > 0) begin
        int k;
        k = 256 - code_left;
        trk_code_valid[served] <= 1'b1;
        trk_code_bit[served] <= gb_code_chip(TAPS, INIT, (code_start_seen + k) % 1023) != 0;
        code_left--;
        if (code_left == 0) model_active = 1;
      end

      // chip sources
      // The code load starts right after a served chip, so that its last bit
      // never shares a cycle with a chip.
      for (int c = 0; c < NCH; c++) begin
        chip_acc[c] += 3069;
        if (chip_acc[c] >= 81920) begin
          chip_acc[c] -= 81920;
          make_chip(c);
          if (c == served && code_wait_chip) begin
            code_wait_chip = 0;
            code_left = 256;
          end
        end
      end
    end
  end

  // one search job on channel c with the given settings
  task automatic run_job(input int c, input int nlog2, input int klog2, input int dwells, input int accept,
                         input int passes, input int theta, input int start, input int commit_chip,
                         input int commit_nlog2);
    int waited;
    longint t_done;
    reg_srch_nlog2[c*3 +: 3] <= nlog2[2:0];
    reg_srch_klog2[c*2 +: 2] <= klog2[1:0];
    reg_srch_dwells[c*4 +: 4] <= dwells[3:0];
    reg_srch_accept[c*4 +: 4] <= accept[3:0];
    reg_srch_passes[c*8 +: 8] <= passes[7:0];
    reg_srch_theta[c*16 +: 16] <= theta[15:0];
    reg_srch_code_start[c*10 +: 10] <= start[9:0];
    job_nlog2 = nlog2;
    job_klog2 = klog2;
    job_dwells = dwells;
    job_accept = accept;
    job_passes = passes;
    job_theta = theta;
    job_start = start;
    @(posedge clk);
    served = c;
    model_active = 0;
    done_seen = 0;
    code_reqs = 0;
    slews = 0;
    job_obs = 0;
    first_hit_lag = -1;
    seq_srch_req[c] <= 1'b1;
    waited = 0;
    while (srch_grant[c] !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > 100) $fatal(1, "no search grant for channel %0d", c);
    end
    gb_srchm_start(nlog2, klog2, dwells, accept, passes, theta, start, TAPS, INIT);

    // a commit during the pass must not reach the running job
    if (commit_chip > 0) begin
      repeat (commit_chip * 27) @(posedge clk);
      reg_srch_nlog2[c*3 +: 3] <= commit_nlog2[2:0];
      reg_srch_theta[c*16 +: 16] <= 16'd1000;
      reg_srch_klog2[c*2 +: 2] <= 2'd1;
      reg_srch_code_start[c*10 +: 10] <= 10'(start + 17);
    end
    while (!done_seen) @(posedge clk);
    @(posedge clk);
    if (srch_grant[c]) fail("grant still high the cycle after done");
    if (code_reqs != 1) fail($sformatf("%0d code requests in one job", code_reqs));
    while (truth_chip < 0 || want_truth) @(posedge clk);
    model_active = 0;
    jobs++;
    $display("job %0d ch %0d N %0d K %0d V %0d acc %0d passes %0d: found %0d target %0d truth %0d slews %0d obs %0d errors %0d",
             jobs, c, 1 << nlog2, 1 << klog2, dwells, accept, passes, job_result_found, job_result_target,
             truth_chip, slews, obs_checked, errors);
    repeat (3) @(posedge clk);
  endtask

  // abort mid-pass: acknowledge, silence, then a clean job
  task automatic abort_job(input int c, input int after_chips);
    int waited;
    reg_srch_nlog2[c*3 +: 3] <= 3'd5;
    reg_srch_klog2[c*2 +: 2] <= 2'd2;
    reg_srch_dwells[c*4 +: 4] <= 4'd1;
    reg_srch_accept[c*4 +: 4] <= 4'd1;
    reg_srch_passes[c*8 +: 8] <= 8'd1;
    reg_srch_theta[c*16 +: 16] <= 16'd16384;
    reg_srch_code_start[c*10 +: 10] <= 10'd5;
    job_klog2 = 2;
    job_start = 5;
    @(posedge clk);
    served = c;
    model_active = 0;
    done_seen = 0;
    code_reqs = 0;
    seq_srch_req[c] <= 1'b1;
    waited = 0;
    while (srch_grant[c] !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > 100) $fatal(1, "no search grant for channel %0d", c);
    end
    gb_srchm_start(5, 2, 1, 1, 1, 16384, 5, TAPS, INIT);
    repeat (after_chips * 27) @(posedge clk);
    seq_abort[c] <= 1'b1;
    seq_srch_req[c] <= 1'b0;
    @(posedge clk);
    model_active = 0;
    code_left = 0;
    code_wait_chip = 0;
    @(posedge clk);
    for (int k = 0; k < 40; k++) begin
      if (srch_abort_ack[c] !== 1'b1) fail($sformatf("abort acknowledge low %0d cycles into the abort", k + 1));
      if (srch_grant[c] === 1'b1 && k > 0) fail("grant held during abort");
      @(posedge clk);
    end
    seq_abort[c] <= 1'b0;
    repeat (3) @(posedge clk);
    if (srch_abort_ack[c] !== 1'b0) fail("abort acknowledge still high after the abort fell");
    if (done_seen) fail("done after abort");
    jobs++;
    $display("job %0d ch %0d aborted after %0d chips, errors %0d", jobs, c, after_chips, errors);
  endtask

  // 0 when the hypothesis that ends on local chip index lines up with the
  // received code, valid for whole-chip offsets until the first slew
  function automatic int claim_lag(input int index);
    int rx;
    rx = (index * 256 + phase_off[served]) >>> 8;
    return (((job_start + 255 - rx) % 1023) + 1023) % 1023;
  endfunction

  // received phase that puts a given code start's planted phase near scan chip lead
  function automatic int offset_for(input int c, input int start, input int lead);
    return 256 * ((((start + 244 - lead - local_chip[c]) % 1023) + 1023) % 1023);
  endfunction

  // choose a code start that puts the planted phase near the start of the scan
  function automatic int start_for(input int c, input int lead);
    int rx;
    rx = (local_chip[c] * 256 + phase_off[c]) >>> 8;
    return (((rx + 11 + lead - 255) % 1023) + 1023) % 1023;
  endfunction

  task automatic set_source(input int c, input int m, input real a, input real sigma, input int off,
                            input bit alt, input int sf_chips, input int m0_chip);
    mode[c] = m;
    amplitude[c] = a;
    noise[c] = sigma;
    phase_off[c] = off;
    alt_data[c] = alt;
    sf[c] = sf_chips;
    m0[c] = m0_chip;
    echo_amplitude[c] = 0.0;
    echo_lead[c] = 0;
    echo_chips[c] = 0;
    nco_slew[c] = 0;
  endtask

  int found_count;

  initial begin
    gb_dpi_seed(1);
    for (int c = 0; c < NCH; c++) begin
      chip_acc[c] = c * 40000;
      local_chip[c] = 100 + 300 * c;
      phase_off[c] = 0;
      mode[c] = MODE_RANDOM;
      amplitude[c] = 0.0;
      noise[c] = 0.0;
      sf[c] = 12;
      m0[c] = 0;
      alt_data[c] = 0;
      echo_amplitude[c] = 0.0;
      echo_lead[c] = 0;
      echo_chips[c] = 0;
      nco_slew[c] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // full-scale aligned code at every N
    for (int n = 0; n <= 6; n++) begin
      set_source(0, MODE_PLANT, 15.0, 0.0, 256 * 37, 0, 12, 0);
      run_job(0, n, 2, 1, 1, 1, 19661, start_for(0, 60), 0, 0);
      if (!job_result_found) fail($sformatf("full-scale code not found at N = %0d", 1 << n));
    end

    // random 4-bit codes, two passes with a slew between them
    for (int n = 0; n <= 6; n++) begin
      set_source(1, MODE_RANDOM, 0.0, 0.0, 0, 0, 12, 0);
      run_job(1, n, 2, 2, 1, 2, 16384, $urandom_range(0, 1022), 0, 0);
    end

    // a transition every 12 chips, worst and other offsets, full scale
    set_source(0, MODE_PLANT, 15.0, 0.0, 256 * 5 + 128, 1, 12, 4);
    run_job(0, 5, 2, 3, 2, 2, 19661, start_for(0, 40), 0, 0);
    set_source(0, MODE_PLANT, 15.0, 0.0, 256 * 9, 1, 12, 0);
    run_job(0, 6, 0, 1, 1, 1, 19661, start_for(0, 40), 0, 0);

    // commit of N during a pass, then the next job takes it
    set_source(1, MODE_RANDOM, 0.0, 0.0, 0, 0, 12, 0);
    run_job(1, 3, 2, 1, 1, 1, 30000, 200, 600, 5);
    run_job(1, 5, 1, 1, 1, 1, 30000, 201, 0, 0);

    // abort in the middle of a scan, then the same channel searches cleanly
    set_source(0, MODE_PLANT, 15.0, 0.0, 256 * 21, 0, 12, 0);
    abort_job(0, 400);
    run_job(0, 5, 2, 1, 1, 1, 19661, start_for(0, 60), 0, 0);
    if (!job_result_found) fail("full-scale code not found after an abort");

    // planted code phase with noise and data: detection and handoff
    found_count = 0;
    for (int trial = 0; trial < 2; trial++) begin
      set_source(trial, MODE_PLANT, 6.0, 4.0, 256 * (123 + trial) + 64 * trial, 1, 12, 3 + trial);
      run_job(trial, 5, 2, 3, 2, 4, 19661, start_for(trial, 200), 0, 0);
      if (job_result_found) begin
        int diff;
        diff = ((job_result_target - truth_chip) % 1023 + 1023 + 511) % 1023 - 511;
        if (diff < -1 || diff > 1)
          fail($sformatf("handoff target %0d, received chip %0d", job_result_target, truth_chip));
        else
          found_count++;
      end
    end
    if (found_count != 2) fail($sformatf("planted code phase found in %0d of 2 trials", found_count));

    // A strong echo 700 chips ahead gives the largest crossing of pass 1, near
    // chip 400. It lasts into the first dwell only, so pass 1 fails with one
    // crossing, and pass 2 must hand over the true phase, which sits near chip
    // 1,100 of pass 1. The first chip after the slew comes early.
    set_source(0, MODE_PLANT, 5.0, 3.0, 256 * 31 + 96, 1, 12, 2);
    echo_amplitude[0] = 8.0;
    echo_lead[0] = 700;
    echo_chips[0] = 1800;
    nco_slew[0] = 1;
    run_job(0, 5, 2, 3, 2, 4, 19661, start_for(0, 1100), 0, 0);
    if (gb_srchm_pass() != 1 || slews != 1)
      fail($sformatf("echo: model ended in pass %0d after %0d slews, a rejected first pass expected",
                     gb_srchm_pass(), slews));
    if (!job_result_found) begin
      fail("echo: true code phase not found in the second pass");
    end else begin
      int diff;
      diff = ((job_result_target - truth_chip) % 1023 + 1023 + 511) % 1023 - 511;
      if (diff < -1 || diff > 1)
        fail($sformatf("echo: handoff target %0d, received chip %0d", job_result_target, truth_chip));
    end

    // Noise-free 3 + 3j chips put R^ at 1.125 on the true phase, and code start
    // 961 has sidelobes of 0.332 and 0.301 at 644 and 649 chips past it. With
    // the true phase near chip 900 of the pass both sidelobes cross first, and they
    // recur on every dwell, so only the largest crossing hands over correctly.
    set_source(0, MODE_PLANT, 3.0, 0.0, offset_for(0, 961, 900), 0, 12, 0);
    run_job(0, 5, 2, 3, 2, 1, 19661, 961, 0, 0);
    $display("sidelobe: first crossing %0d chips off the true phase", first_hit_lag);
    if (first_hit_lag <= 1 || first_hit_lag >= 1022)
      fail($sformatf("sidelobe: first crossing %0d chips off the true phase, a sidelobe expected", first_hit_lag));
    if (!job_result_found || job_result_target != truth_chip)
      fail($sformatf("sidelobe: found %0d target %0d, received chip %0d", job_result_found, job_result_target,
                     truth_chip));

    // accept count 0 succeeds at the end of the scan, e = 1,278 - b
    set_source(0, MODE_PLANT, 15.0, 0.0, 256 * 77, 0, 12, 0);
    run_job(0, 5, 2, 3, 0, 1, 19661, start_for(0, 500), 0, 0);
    if (!job_result_found || job_result_target != truth_chip)
      fail($sformatf("accept 0: found %0d target %0d, received chip %0d", job_result_found, job_result_target,
                     truth_chip));
    if (job_obs != 1023) fail($sformatf("accept 0: %0d hypotheses, the scan alone expected", job_obs));

    // accept count 0 still needs a crossing
    set_source(1, MODE_RANDOM, 0.0, 0.0, 0, 0, 12, 0);
    run_job(1, 5, 0, 3, 0, 1, 65535, 321, 0, 0);
    if (job_result_found || job_obs != 1023)
      fail($sformatf("accept 0 without a crossing: found %0d after %0d hypotheses", job_result_found, job_obs));

    // an accept count above V fails every pass at the end of its scan
    set_source(0, MODE_PLANT, 15.0, 0.0, 256 * 90, 0, 12, 0);
    run_job(0, 5, 2, 2, 3, 2, 19661, start_for(0, 300), 0, 0);
    if (job_result_found || job_obs != 2046 || slews != 1)
      fail($sformatf("accept above V: found %0d after %0d hypotheses and %0d slews", job_result_found, job_obs, slews));

    // Both channels ask in one cycle. Channel 0 was served last, so channel 1
    // goes first and channel 0 follows. Each job is aborted in its first
    // grant cycle and must give no slew, observation or done. A request held
    // with its abort high is never granted.
    job_start = 5;
    reg_srch_code_start <= {10'd5, 10'd5};
    @(posedge clk);
    served = 1;
    model_active = 0;
    done_seen = 0;
    slews = 0;
    seq_srch_req <= 2'b11;
    for (int k = 0; k < 2; k++) begin
      automatic int c = 1 - k;
      automatic int waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (srch_grant == 2'b00 && waited < 200);
      if (srch_grant != 2'(1 << c))
        fail($sformatf("same-cycle requests: grant %b, channel %0d expected", srch_grant, c));
      seq_abort[c] = 1'b1;
      seq_srch_req[c] = 1'b0;
      @(negedge clk);
      if (srch_abort_ack[c] !== 1'b1) fail($sformatf("channel %0d: no acknowledge of the abort at job start", c));
      if (srch_grant[c] === 1'b1) fail($sformatf("channel %0d: grant held after the abort at job start", c));
      code_left = 0;
      code_wait_chip = 0;
      model_active = 0;
      served = 1 - c;
    end
    seq_srch_req = 2'b11;
    repeat (2000) begin
      @(negedge clk);
      if (srch_grant !== 2'b00) fail($sformatf("grant %b with both aborts high", srch_grant));
    end
    seq_srch_req = 2'b00;
    @(negedge clk);
    seq_abort = 2'b00;
    repeat (3000) @(negedge clk);
    if (done_seen || slews != 0) fail("done or slew after an abort at job start");
    if (srch_abort_ack !== 2'b00 || srch_grant !== 2'b00)
      fail($sformatf("after the aborts: acknowledge %b grant %b", srch_abort_ack, srch_grant));
    jobs += 2;

    $display("%0d jobs, %0d observations checked, %0d errors, %0d cycles", jobs, obs_checked, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
