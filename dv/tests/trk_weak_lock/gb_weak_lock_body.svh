// Weak-signal pull-in and hold, one receive channel and the loop processor

`include "gb_chan_loop_env.svh"

// case settings, each open to a plusarg
int seed = SEED;
real residual_hz = RESIDUAL_HZ;
real code_offset = CODE_OFFSET;
longint hold_cycles = HOLD_CYCLES;

initial begin
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("residual=%f", residual_hz));
  void'($value$plusargs("code_offset=%f", code_offset));
  void'($value$plusargs("hold=%d", hold_cycles));
end

// One case: the stimulus from its seed, the handoff, then TRACK within
// LIMIT_PULL_IN and held for hold_cycles. The last line gives the figures.
task automatic run_case();
  longint start, track_at, left_at;
  int next_state;

  rst_n = 1'b0;
  source_on = 1'b0;
  reg_ch_ctrl = '0;
  source = gb_stim_new(seed, chip_snr_db, DOPPLER_HZ, DOPPLER_RATE, 0.25, 517.3, sf, 3, REG_CH_CODE_TAPS_RST,
                       REG_CH_CODE_INIT_RST);
  gb_stim_random_symbols(source, 4096, seed + 1);
  cycles(4);
  rst_n = 1'b1;
  source_on = 1'b1;
  cycles(4);

  // centre word at the residual from the Doppler at the handoff
  reg_ch_dop_centre = 32'($rtoi(-(DOPPLER_HZ + DOPPLER_RATE * real'(AGC_SETTLE) / FS_HZ + residual_hz) / HZ_PER_LSB));
  reg_ch_ctrl = 8'h01 | (8'd1 << CH_CTRL_ACQ_SEL_LSB);
  hand_over(code_offset);
  start = cycle;
  cycles(400);
  $display("seed %0d: PULL_IN at cycle %0d, Doppler error %0.1f Hz, code error %0.3f chip after the slew", seed, start,
           doppler_error_hz(), code_error_chips());

  track_at = -1;
  left_at = -1;
  next_state = ST_PULL_IN;
  while (track_at < 0 || cycle - track_at < hold_cycles) begin
    cycles(SAMPLE_STEP);
    if (track_at < 0 && int'(seq_state) == ST_TRACK) begin
      track_at = cycle;
      $display("seed %0d: TRACK %0d cycles (%0.1f ms) after PULL_IN, Doppler error %0.1f Hz, code error %0.3f chip",
               seed, track_at - start, real'(track_at - start) / FS_HZ * 1.0e3, doppler_error_hz(),
               code_error_chips());
    end
    if (int'(seq_state) != (track_at < 0 ? ST_PULL_IN : ST_TRACK)) begin
      left_at = cycle;
      next_state = int'(seq_state);
      break;
    end
  end

  if (track_at < 0)
    fail($sformatf("seed %0d: PULL_IN left for state %0d after %0d cycles without TRACK", seed, next_state,
                   left_at - start));
  else if (left_at >= 0)
    fail($sformatf("seed %0d: TRACK lost %0d cycles after it was reached", seed, left_at - track_at));
  $display("RESULT seed %0d snr %0.1f sf %0d residual %0.1f offset %0.3f track %0d held %0d", seed, chip_snr_db, sf,
           residual_hz, code_offset, track_at < 0 ? -1 : track_at - start,
           track_at < 0 ? 0 : (left_at < 0 ? cycle : left_at) - track_at);
  source_on = 1'b0;
  gb_stim_delete(source);
endtask

initial begin
  #1;
  $display("weak-signal lock at SF %0d, chip SNR %0.1f dB, Doppler %0.0f Hz at %0.0f Hz/s", sf, chip_snr_db, DOPPLER_HZ,
           DOPPLER_RATE);
  run_case();
  if (errors == 0) $display("TEST PASSED");
  else $fatal(1, "%0d errors", errors);
  $finish;
end
