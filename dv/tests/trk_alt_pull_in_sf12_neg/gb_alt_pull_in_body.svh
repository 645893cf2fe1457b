// Code pull-in with a data transition in every symbol, one receive channel and the loop processor

`include "gb_chan_loop_env.svh"

localparam int DATA_ALTERNATING = 0;
localparam int DATA_RANDOM = 1;
localparam int DATA_CONSTANT = 2;

// Bounds on the code error against the stimulus:
// - GROWTH_MARGIN: the DLL error keeps its sign and stays below saturation
//   over the half chip a search can leave (Per interval), so the error never
//   grows past the handoff error by more than the noise of 30 dB.
// - SETTLE_BOUND from SETTLE_INTERVALS after PULL_IN on: a quarter chip falls
//   below 1/16 within about 50 intervals (Per interval), and so does half a
//   chip below 1/8. We allow twice that.
// - TRACK_BOUND from the same time on in TRACK: the prompt phase is the
//   received code to within the loop's tracking error (Phase outputs and
//   their latency), 1/8 chip as in the other tracking tests.
// - LOCK_BOUND: the code test fails beyond 0.22 chip at spacing 13 and the
//   reset CODE_LOCK_TH without noise (Lock detectors), and beyond about 0.37
//   chip in an interval marked by a half dump (Per interval), which is every
//   interval before symbol lock, so code lock is never high 0.4 chip or more
//   off.
// - TRACK_INTERVALS and HOLD_INTERVALS, at the reset LOCK_IN only: TRACK
//   within 270 intervals of PULL_IN, the slowest of the runs at SF 12 and
//   0 dB from 156 Hz, and no loss after it (Settling after lock). With a
//   smaller LOCK_IN the carrier can pass its test in a swing and TRACK can be
//   entered and lost again, as that section explains, so the case then only
//   ends at a loss, and a loss before SETTLE_INTERVALS leaves the settling
//   unchecked.
localparam real GROWTH_MARGIN = 0.05;
localparam real SETTLE_BOUND = 0.125;
localparam int SETTLE_INTERVALS = 100;
localparam real TRACK_BOUND = 0.125;
localparam real LOCK_BOUND = 0.4;
localparam int TRACK_INTERVALS = 270;
localparam int CHECK_STEP = 256;
localparam int TRACE_INTERVALS = 20;
localparam real CYCLES_PER_CHIP = 81.92 / 3.069;

int cases = 0;
int failed_cases = 0;

real sweep_offsets[$];
int sweep_transitions[$];
int sweep_lock_in[$];
int data_kind = DATA;

// The first sym_boundary after the handoff slew ends a symbol of symbol
// sync's chips. The pulse comes about 0.27 chip after the end of the chip,
// and the aligned symbol phase there gives the transition's position.
real case_offset = 0.0;
longint boundary_from = -1;
longint boundary_at = -1;
int boundary_found = -1;

always @(posedge clk)
  if (sym_boundary && boundary_from >= 0 && cycle >= boundary_from && boundary_at < 0) begin
    int position = int'($floor(real'(sf) - aligned_symbol_phase(case_offset) + 0.77));
    boundary_at = cycle;
    boundary_found = ((position % sf) + sf) % sf;
  end

task automatic case_fail(string tag, string text);
  if (errors >= 19) $display("case failure, %s: %s (cycle %0d)", tag, text, cycle);
  fail({tag, ": ", text});
endtask

// One case: stimulus, handoff code_offset chip off with the data transition
// at position transition, then the code error every CHECK_STEP cycles until
// TRACK has been held for HOLD_INTERVALS, the channel has left PULL_IN and
// TRACK, or TRACK_INTERVALS have passed without TRACK.
task automatic run_case(int index, real code_offset, int transition);
  longint start, track_at, settled_at, carr_at, code_at, left_at;
  real error, magnitude, growth, worst_settled, worst_lock, residual_hz;
  real carr_error, code_lock_error, track_error, handoff, code_phase;
  int dump_len;
  longint interval, settle_cycles, track_limit, trace_step;
  bit reset_lock_in, done;
  string tag;
  int case_errors = errors;

  // interval length from the dump length, DUMP_LEN when set and below SF
  dump_len = int'(reg_trk[TRK_DUMP_LEN_LSB+:10]);
  if (dump_len == 0 || dump_len >= sf) dump_len = sf;
  interval = longint'(real'(dump_len << reg_loop0[LOOP0_DUMPS_LOG2_LSB+:3]) * CYCLES_PER_CHIP);
  settle_cycles = SETTLE_INTERVALS * interval;
  track_limit = TRACK_INTERVALS * interval;
  trace_step = TRACE_INTERVALS * interval / CHECK_STEP * CHECK_STEP;
  reset_lock_in = reg_loop2[LOOP2_LOCK_IN_LSB+:4] == REG_CH_LOOP2_RST[LOOP2_LOCK_IN_LSB+:4];
  handoff = code_offset < 0.0 ? -code_offset : code_offset;

  residual_hz = index % 2 == 0 ? RESIDUAL_HZ : -RESIDUAL_HZ;
  tag = $sformatf("LOCK_IN %0d offset %+0.3f transition %0d", reg_loop2[LOOP2_LOCK_IN_LSB+:4], code_offset,
                  transition);
  rst_n = 1'b0;
  source_on = 1'b0;
  reg_ch_ctrl = '0;
  code_phase = 673.453 + 87.17 * real'(index);
  while (code_phase >= 1023.0) code_phase -= 1023.0;
  source = gb_stim_new(SEED + index, chip_snr_db, DOPPLER_HZ, 0.0, 0.814 + 0.37 * real'(index), code_phase, sf, 0,
                       REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
  case (data_kind)
    DATA_ALTERNATING: begin
      gb_stim_push_symbol(source, 1);
      gb_stim_push_symbol(source, -1);
    end
    DATA_RANDOM: gb_stim_random_symbols(source, 4096, SEED + index);
    default: gb_stim_push_symbol(source, 1);
  endcase
  cycles(4);
  rst_n = 1'b1;
  source_on = 1'b1;
  cycles(4);

  reg_ch_dop_centre = 32'($rtoi(-(DOPPLER_HZ + residual_hz) / HZ_PER_LSB));
  reg_ch_ctrl = 8'h01 | (8'd1 << CH_CTRL_ACQ_SEL_LSB);
  case_offset = code_offset;
  boundary_at = -1;
  hand_over(code_offset, transition);
  start = cycle;
  boundary_from = start + 400;
  cycles(400);
  $display("%s: PULL_IN at cycle %0d, Doppler error %0.1f Hz, code error %+0.3f chip after the slew", tag, start,
           doppler_error_hz(), code_error_chips());

  growth = 0.0;
  worst_settled = 0.0;
  worst_lock = 0.0;
  track_at = -1;
  settled_at = -1;
  carr_at = -1;
  code_at = -1;
  left_at = -1;
  carr_error = 0.0;
  code_lock_error = 0.0;
  track_error = 0.0;
  done = 1'b0;
  while (!done) begin
    cycles(CHECK_STEP);
    error = code_error_chips();
    magnitude = error < 0.0 ? -error : error;

    if ((cycle - start) % trace_step < CHECK_STEP)
      $display("%s: cycle %0d, %0d after PULL_IN, state %0d, locks %b%b, code error %+0.3f chip", tag, cycle,
               cycle - start, seq_state, loop_code_lock, loop_carr_lock, error);
    if (boundary_found >= 0) begin
      if (boundary_found != transition)
        case_fail(tag, $sformatf("the transition lies at chip %0d of the symbol", boundary_found));
      boundary_found = -1;
    end

    // state and lock events
    if (int'(seq_state) != ST_PULL_IN && int'(seq_state) != ST_TRACK) begin
      left_at = cycle - start;
      $display("%s: state %0d %0d cycles after PULL_IN, code error %+0.3f chip", tag, seq_state, left_at, error);
      break;
    end
    if (carr_at < 0 && loop_carr_lock) begin
      carr_at = cycle - start;
      carr_error = error;
    end
    if (code_at < 0 && loop_code_lock) begin
      code_at = cycle - start;
      code_lock_error = error;
    end
    if (track_at < 0 && int'(seq_state) == ST_TRACK) begin
      track_at = cycle - start;
      track_error = error;
      $display("%s: TRACK %0d cycles after PULL_IN, code error %+0.3f chip", tag, track_at, error);
    end

    // code error against the bounds
    if (magnitude - handoff > growth) growth = magnitude - handoff;
    if (settled_at < 0 && magnitude < SETTLE_BOUND) settled_at = cycle - start;
    if (cycle - start >= settle_cycles && magnitude > worst_settled) worst_settled = magnitude;
    if (loop_code_lock && magnitude > worst_lock) worst_lock = magnitude;

    if (track_at >= 0 && cycle - start - track_at >= HOLD_INTERVALS * interval) done = 1'b1;
    if (track_at < 0 && cycle - start > track_limit) done = 1'b1;
    if (magnitude > 1.5) done = 1'b1;
  end

  boundary_from = -1;
  if (boundary_at < 0) case_fail(tag, "no symbol boundary after the handoff slew");
  if (growth > GROWTH_MARGIN)
    case_fail(tag, $sformatf("code error grew %0.3f chip past the handoff error, margin %0.3f", growth,
                             GROWTH_MARGIN));
  if (settled_at > settle_cycles || (settled_at < 0 && (left_at < 0 || left_at >= settle_cycles)))
    case_fail(tag, $sformatf("code error not below %0.3f chip within %0d cycles of PULL_IN", SETTLE_BOUND,
                             settle_cycles));
  if (worst_settled > (track_at >= 0 ? TRACK_BOUND : SETTLE_BOUND))
    case_fail(tag, $sformatf("code error %0.3f chip from %0d cycles after PULL_IN on", worst_settled,
                             settle_cycles));
  if (worst_lock >= LOCK_BOUND)
    case_fail(tag, $sformatf("code lock with the code %0.3f chip off, bound %0.3f", worst_lock, LOCK_BOUND));
  if (reset_lock_in && track_at < 0)
    case_fail(tag, $sformatf("no TRACK within %0d cycles of PULL_IN", track_limit));
  if (reset_lock_in && track_at >= 0 && left_at >= 0)
    case_fail(tag, $sformatf("TRACK left %0d cycles after it was reached", left_at - track_at));

  cases++;
  if (errors != case_errors) failed_cases++;
  $display({$sformatf("RESULT sf %0d data %0d lock_in %0d offset %+0.3f transition %0d growth %0.3f settled %0d ",
                      sf, data_kind, reg_loop2[LOOP2_LOCK_IN_LSB+:4], code_offset, transition, growth, settled_at),
            $sformatf("carr_lock %0d %+0.3f code_lock %0d %+0.3f track %0d %+0.3f left %0d ", carr_at, carr_error,
                      code_at, code_lock_error, track_at, track_error, left_at),
            $sformatf("worst_lock %0.3f worst_settled %0.3f end %+0.3f %s", worst_lock, worst_settled, error,
                      errors == case_errors ? "PASS" : "FAIL")});
  source_on = 1'b0;
  gb_stim_delete(source);
endtask

// +offset=<chip>, +transition=<chip> and +lock_in=<n> replace the lists, and
// +data=<kind> the data
initial begin
  real offset;
  int transition;
  int index;

  #1;
  void'($value$plusargs("data=%d", data_kind));
  if ($value$plusargs("lock_in=%d", transition)) sweep_lock_in.push_back(transition);
  else foreach (LOCK_IN[i]) sweep_lock_in.push_back(LOCK_IN[i]);
  if ($value$plusargs("offset=%f", offset)) sweep_offsets.push_back(offset);
  else foreach (OFFSETS[i]) sweep_offsets.push_back(OFFSETS[i]);
  if ($value$plusargs("transition=%d", transition)) sweep_transitions.push_back(transition);
  else if (TRANSITIONS[0] < 0) for (int i = 0; i < sf; i++) sweep_transitions.push_back(i);
  else foreach (TRANSITIONS[i]) sweep_transitions.push_back(TRANSITIONS[i]);

  $display("code pull-in at SF %0d, data %0d, chip SNR %0.1f dB, LOOP0 0x%08h, LOOP2 0x%08h, TRK 0x%08h", sf,
           data_kind, chip_snr_db, reg_loop0, reg_loop2, reg_trk);
  index = 0;
  foreach (sweep_lock_in[k]) begin
    reg_loop2[LOOP2_LOCK_IN_LSB+:4] = 4'(sweep_lock_in[k]);
    foreach (sweep_offsets[i])
      foreach (sweep_transitions[j]) begin
        run_case(index, sweep_offsets[i], sweep_transitions[j]);
        index++;
      end
  end
  $display("%0d of %0d cases failed", failed_cases, cases);
  if (errors == 0) $display("TEST PASSED");
  else $fatal(1, "%0d errors", errors);
  $finish;
end
