// Pull-in from a set frequency error, one receive channel and the loop processor

`include "gb_chan_loop_env.svh"

// last sample outside a bound, relative to PULL_IN and TRACK
function automatic void report_settling(real residual_hz, real bound_hz, longint outside, longint start,
                                        longint track_at);
  string relation = "";
  if (track_at >= 0)
    relation = $sformatf(", %0d cycles %s TRACK", outside > track_at ? outside - track_at : track_at - outside,
                         outside > track_at ? "after" : "before");
  $display("case %+0.0f Hz: within %0.0f Hz from %0d cycles (%0.2f ms) after PULL_IN%s", residual_hz, bound_hz,
           outside - start, real'(outside - start) / FS_HZ * 1.0e3, relation);
endfunction

// One case: the stimulus from its seed, the handoff, then the Doppler error
// sampled every SAMPLE_STEP cycles. The bound holds from CHECK_FROM_TRACK
// cycles after TRACK, or from CHECK_FROM_PULL_IN cycles after PULL_IN, until
// HOLD_CYCLES after that or after TRACK, whichever is later, and the channel
// must stay in TRACK once there. TRACK must come within TRACK_LIMIT cycles of
// PULL_IN, and the error must stay within 20 Hz from SETTLE_20_LIMIT cycles
// after PULL_IN.
task automatic run_case(int seed, real residual_hz, real code_offset);
  longint start, track_at, check_at, outside_20, outside_40;
  real error, magnitude, worst_held, worst_code, start_error;
  real code_error;

  rst_n = 1'b0;
  source_on = 1'b0;
  reg_ch_ctrl = '0;
  source = gb_stim_new(seed, chip_snr_db, DOPPLER_HZ, DOPPLER_RATE, 0.25, 517.3, SF, 3, REG_CH_CODE_TAPS_RST,
                       REG_CH_CODE_INIT_RST);
  gb_stim_random_symbols(source, 1024, seed + 1);
  cycles(4);
  rst_n = 1'b1;
  source_on = 1'b1;
  cycles(4);

  // centre word at the residual from the Doppler at the handoff
  reg_ch_dop_centre = 32'($rtoi(-(DOPPLER_HZ + DOPPLER_RATE * real'(AGC_SETTLE) / FS_HZ + residual_hz) / HZ_PER_LSB));
  reg_ch_ctrl = 8'h01 | (8'd1 << CH_CTRL_ACQ_SEL_LSB);
  hand_over(code_offset);
  start = cycle;
  start_error = doppler_error_hz();
  cycles(400);
  $display("case %+0.0f Hz: PULL_IN at cycle %0d, Doppler error %0.1f Hz, code error %0.3f chip after the slew",
           residual_hz, start, start_error, code_error_chips());

  track_at = -1;
  check_at = CHECK_FROM_TRACK < 0 ? start + CHECK_FROM_PULL_IN : -1;
  outside_20 = start;
  outside_40 = start;
  worst_held = 0.0;
  worst_code = 0.0;
  while (check_at < 0 || track_at < 0 || cycle < (check_at > track_at ? check_at : track_at) + HOLD_CYCLES) begin
    cycles(SAMPLE_STEP);
    error = doppler_error_hz();
    magnitude = error < 0.0 ? -error : error;
    if (magnitude > 20.0) outside_20 = cycle;
    if (magnitude > 40.0) outside_40 = cycle;
    if (track_at < 0 && int'(seq_state) == ST_TRACK) begin
      track_at = cycle;
      if (CHECK_FROM_TRACK >= 0) check_at = track_at + CHECK_FROM_TRACK;
      $display("case %+0.0f Hz: TRACK %0d cycles (%0.2f ms) after PULL_IN, Doppler error %0.1f Hz", residual_hz,
               track_at - start, real'(track_at - start) / FS_HZ * 1.0e3, error);
    end
    if (track_at < 0 && TRACK_LIMIT >= 0 && cycle - start > TRACK_LIMIT) begin
      fail($sformatf("case %+0.0f Hz: no TRACK within %0d cycles of PULL_IN, Doppler error %0.1f Hz", residual_hz,
                     TRACK_LIMIT, error));
      break;
    end
    if (track_at < 0 && int'(seq_state) != ST_PULL_IN) begin
      fail($sformatf("case %+0.0f Hz: PULL_IN left for state %0d after %0d cycles, Doppler error %0.1f Hz",
                     residual_hz, seq_state, cycle - start, error));
      break;
    end
    if (track_at >= 0 && int'(seq_state) != ST_TRACK) begin
      fail($sformatf("case %+0.0f Hz: TRACK left for state %0d after %0d cycles, Doppler error %0.1f Hz", residual_hz,
                     seq_state, cycle - track_at, error));
      break;
    end
    if (check_at >= 0 && cycle >= check_at) begin
      if (magnitude > worst_held) worst_held = magnitude;
      if (track_at >= 0) begin
        code_error = code_error_chips();
        if (code_error < 0.0) code_error = -code_error;
        if (code_error > worst_code) worst_code = code_error;
      end
    end
  end

  report_settling(residual_hz, 20.0, outside_20, start, track_at);
  report_settling(residual_hz, 40.0, outside_40, start, track_at);
  if (SETTLE_20_LIMIT >= 0 && outside_20 - start > SETTLE_20_LIMIT)
    fail($sformatf("case %+0.0f Hz: Doppler error over 20 Hz %0d cycles after PULL_IN, limit %0d", residual_hz,
                   outside_20 - start, SETTLE_20_LIMIT));
  if (check_at >= 0 && cycle > check_at) begin
    $display("case %+0.0f Hz: largest Doppler error %0.1f Hz and code error %0.3f chip from cycle %0d", residual_hz,
             worst_held, worst_code, check_at);
    if (worst_held > BOUND_HZ)
      fail($sformatf("case %+0.0f Hz: Doppler error %0.1f Hz after settling, bound %0.0f Hz", residual_hz, worst_held,
                     BOUND_HZ));
    if (CODE_BOUND > 0.0 && worst_code > CODE_BOUND)
      fail($sformatf("case %+0.0f Hz: code error %0.3f chip after settling, bound %0.3f chip", residual_hz, worst_code,
                     CODE_BOUND));
  end
  source_on = 1'b0;
  gb_stim_delete(source);
endtask

initial begin
  $display("pull-in at SF %0d, chip SNR %0.1f dB, Doppler %0.0f Hz at %0.0f Hz/s", SF, chip_snr_db, DOPPLER_HZ,
           DOPPLER_RATE);
  run_case(SEED, 156.0, 0.25);
  run_case(SEED + 10, -156.0, -0.25);
  if (errors == 0) $display("TEST PASSED");
  else $fatal(1, "%0d errors", errors);
  $finish;
end
