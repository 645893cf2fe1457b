// Top level, small build: code pull-in and TRACK on a telecommand acquisition sequence at SF 12
`timescale 1ns / 1ps
`define GB_WATCHDOG 4000000
module tb_top_tc_alt_sf12_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  import gb_tc_model_pkg::gbt_stream_new;
  import gb_tc_model_pkg::gbt_bits;
  import gb_tc_stim_pkg::gbt_stim_source;

  // the uplink: 30 dB chip SNR, one bit a symbol, symbols from chip 0 on
  localparam int STIM_SEED = 2;
  localparam real CHIP_SNR_DB = 30.0;
  localparam real DOPPLER_HZ = 52362.0;
  localparam real CARRIER_PHASE = 0.814;
  localparam real CODE_PHASE = 673.453;
  localparam int SF = 12;

  // channel words, the others at reset
  localparam logic [31:0] CH_SF_WORD = 32'h0100_000C;
  localparam logic [31:0] CH_SRCH_WORD = 32'h0008_1215;
  localparam logic [31:0] CH_THETA_WORD = 32'h0000_4CCD;
  localparam logic [31:0] CH_FLL_WORD = 32'h2880_1D00;
  localparam logic [31:0] CH_DOP_CENTRE_WORD = 32'hFFD5_FCE7;
  localparam logic [31:0] CH_TRK_WORD = 32'h0000_000D;
  localparam logic [31:0] CH_LOOP0_WORD = 32'h3000_0240;
  localparam logic [31:0] CH_LOOP1_WORD = 32'h0844_0880;
  localparam logic [31:0] CH_LOOP2_WORDS[2] = '{32'h3FB8_5B6C, 32'h30B8_5B6C};

  // Bounds on the code error against the stimulus, the same as in the
  // alternating-data pull-in benches: growth past the handoff error 0.05
  // chip, below 1/8 chip from 100 intervals after PULL_IN on (Per interval),
  // in TRACK and in CH_CODE_PHASE within 1/8 chip (Phase outputs and their
  // latency), code lock only below 0.4 chip (Lock detectors, and Per
  // interval for intervals marked by a half dump), and at the
  // reset LOCK_IN TRACK within 270 intervals and held (Settling after lock).
  // At LOCK_IN 0 TRACK can come in a carrier swing and be lost again, so
  // only the code bounds apply there, and a loss before 100 intervals leaves
  // the settling unchecked. An interval is 8 dumps of 12 chips.
  localparam real GROWTH_MARGIN = 0.05;
  localparam real SETTLE_BOUND = 0.125;
  localparam real TRACK_BOUND = 0.125;
  localparam real LOCK_BOUND = 0.4;
  localparam longint INTERVAL = 2563;
  localparam longint SETTLE_CYCLES = 100 * INTERVAL;
  localparam longint TRACK_LIMIT = 270 * INTERVAL;
  localparam longint HOLD_CYCLES = 40 * INTERVAL;
  localparam longint PULL_IN_LIMIT = 2000000;
  localparam int POLL = 1000;
  localparam int PHASE_READS = 8;

  int stim_seed = STIM_SEED;

  // stimulus code phase in the setup cycle of a CH_CODE_PHASE read
  real phase_truth;
  bit phase_seen;

  always @(negedge clk)
    if (apb.psel && !apb.penable && !apb.pwrite && apb.paddr == ch_reg(0, REG_CH_CODE_PHASE)) begin
      phase_truth = gb_model_pkg::gb_stim_true_code_phase(source[0]);
      phase_seen  = 1'b1;
    end

  // One run from reset: the uplink, the channel words with the given LOOP2,
  // then the code error through PULL_IN and TRACK from the code probe.
  task automatic run_link(logic [31:0] loop2);
    logic [31:0] status;
    logic [31:0] phase_word;
    int stream;
    int probe;
    int state;
    int reads;
    bit reset_lock_in;
    bit reached;
    longint start, track_at, settled_at, left_at;
    real error, magnitude, handoff, growth, worst_lock, worst_settled, worst_track, register_error, worst_register;
    string tag;

    tag = $sformatf("LOOP2 0x%08h", loop2);
    reset_lock_in = loop2[LOOP2_LOCK_IN_LSB+:4] == REG_CH_LOOP2_RST[LOOP2_LOCK_IN_LSB+:4];
    source_on[0] = 1'b0;
    truth_on = 1'b0;
    stream = gbt_stream_new();
    gbt_bits(stream, 1, 1);
    source[0] = gb_stim_new(stim_seed, CHIP_SNR_DB, DOPPLER_HZ, 0.0, CARRIER_PHASE, CODE_PHASE, SF, 0,
                            REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
    // The stream holds bit 1 and sends the alternating idle past its end,
    // so the bits are 1, 0, 1, 0, ... for the whole run.
    gbt_stim_source(source[0], stream);
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];
    source_on[0] = 1'b1;
    hard_reset();

    apb.write(ch_reg(0, REG_CH_SF), CH_SF_WORD);
    apb.write(ch_reg(0, REG_CH_SRCH), CH_SRCH_WORD);
    apb.write(ch_reg(0, REG_CH_THETA), CH_THETA_WORD);
    apb.write(ch_reg(0, REG_CH_FLL), CH_FLL_WORD);
    apb.write(ch_reg(0, REG_CH_DOP_CENTRE), CH_DOP_CENTRE_WORD);
    apb.write(ch_reg(0, REG_CH_TRK), CH_TRK_WORD);
    apb.write(ch_reg(0, REG_CH_LOOP0), CH_LOOP0_WORD);
    apb.write(ch_reg(0, REG_CH_LOOP1), CH_LOOP1_WORD);
    apb.write(ch_reg(0, REG_CH_LOOP2), loop2);
    channel_start(0);

    // acquisition
    wait_state(0, ST_PULL_IN, PULL_IN_LIMIT, reached, 200);
    if (!reached) begin
      fail($sformatf("%s: no PULL_IN within %0d cycles", tag, PULL_IN_LIMIT));
      return;
    end
    start = cycle;
    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    if (probe < 0) begin
      fail("no code probe on channel 0");
      return;
    end
    truth_bound = 1023.0;
    truth_on = 1'b1;
    repeat (400) @(posedge clk);
    @(negedge clk);
    handoff = truth_last[probe] < 0.0 ? -truth_last[probe] : truth_last[probe];
    $display("%s: PULL_IN at cycle %0d, code %+0.3f chip from the stimulus after the handoff slew", tag, start,
             truth_last[probe]);
    if (handoff > 0.5) fail($sformatf("%s: handoff %0.3f chip from the stimulus, beyond half a chip", tag, handoff));

    // pull-in and TRACK, polled
    growth = 0.0;
    worst_lock = 0.0;
    worst_settled = 0.0;
    worst_track = 0.0;
    worst_register = 0.0;
    track_at = -1;
    settled_at = -1;
    left_at = -1;
    reads = 0;
    forever begin
      repeat (POLL) @(posedge clk);
      read_status(0, status);
      @(negedge clk);
      error = truth_last[probe];
      magnitude = error < 0.0 ? -error : error;
      state = int'(status[2:0]);
      if (status[13:0] !== last_status[0][13:0]) begin
        $display("cycle %0d: channel 0 status 0x%04h, state %0d, code %+0.3f chip from the stimulus", cycle,
                 status[13:0], state, error);
        last_status[0] = status;
      end
      if (state != ST_PULL_IN && state != ST_TRACK) begin
        left_at = longint'(cycle) - start;
        break;
      end
      if (track_at < 0 && state == ST_TRACK) track_at = longint'(cycle) - start;

      if (magnitude - handoff > growth) growth = magnitude - handoff;
      if (settled_at < 0 && magnitude < SETTLE_BOUND) settled_at = longint'(cycle) - start;
      if (longint'(cycle) - start >= SETTLE_CYCLES && magnitude > worst_settled) worst_settled = magnitude;
      if (status[CH_STATUS_CODE_LOCK] && magnitude > worst_lock) worst_lock = magnitude;
      if (state == ST_TRACK && magnitude > worst_track) worst_track = magnitude;

      // CH_CODE_PHASE against the stimulus in TRACK
      if (state == ST_TRACK && reads < PHASE_READS && longint'(cycle) - start - track_at >= HOLD_CYCLES / 2) begin
        phase_seen = 1'b0;
        apb.read(ch_reg(0, REG_CH_CODE_PHASE), phase_word);
        if (!phase_seen) fail("no setup cycle seen for a CH_CODE_PHASE read");
        register_error = wrap_chips(real'(phase_word[9:0]) + real'(phase_word[23:16]) / 256.0 - phase_truth);
        $display("cycle %0d: CH_CODE_PHASE 0x%08h, %+0.4f chip from the stimulus", cycle, phase_word, register_error);
        if (register_error < 0.0) register_error = -register_error;
        if (register_error > worst_register) worst_register = register_error;
        reads++;
      end

      if (track_at >= 0 && longint'(cycle) - start - track_at >= HOLD_CYCLES && reads == PHASE_READS) break;
      if (track_at < 0 && longint'(cycle) - start > TRACK_LIMIT) break;
      if (magnitude > 1.5) break;
    end
    truth_on = 1'b0;

    $display({$sformatf("%s: growth %0.3f chip, below %0.3f chip %0d cycles after PULL_IN, TRACK at %0d, ", tag,
                        growth, SETTLE_BOUND, settled_at, track_at),
              $sformatf("left at %0d, code lock up to %0.3f chip off, in TRACK %0.3f, from %0d cycles on %0.3f, ",
                        left_at, worst_lock, worst_track, SETTLE_CYCLES, worst_settled),
              $sformatf("CH_CODE_PHASE up to %0.3f chip off in %0d reads", worst_register, reads)});
    if (growth > GROWTH_MARGIN)
      fail($sformatf("%s: code error grew %0.3f chip past the handoff error, margin %0.3f", tag, growth,
                     GROWTH_MARGIN));
    if (settled_at > SETTLE_CYCLES || (settled_at < 0 && (left_at < 0 || left_at >= SETTLE_CYCLES)))
      fail($sformatf("%s: code error not below %0.3f chip within %0d cycles of PULL_IN", tag, SETTLE_BOUND,
                     SETTLE_CYCLES));
    if (worst_settled > SETTLE_BOUND)
      fail($sformatf("%s: code error %0.3f chip from %0d cycles after PULL_IN on", tag, worst_settled, SETTLE_CYCLES));
    if (worst_lock >= LOCK_BOUND)
      fail($sformatf("%s: code lock with the code %0.3f chip off, bound %0.3f", tag, worst_lock, LOCK_BOUND));
    if (worst_register > TRACK_BOUND)
      fail($sformatf("%s: CH_CODE_PHASE %0.3f chip from the stimulus in TRACK, bound %0.3f", tag, worst_register,
                     TRACK_BOUND));
    if (reset_lock_in) begin
      if (track_at < 0)
        fail($sformatf("%s: no TRACK within %0d cycles of PULL_IN (PULL_IN left at %0d)", tag, TRACK_LIMIT, left_at));
      else if (left_at >= 0) fail($sformatf("%s: TRACK left %0d cycles after it was reached", tag, left_at - track_at));
      else if (reads < PHASE_READS) fail($sformatf("%s: only %0d CH_CODE_PHASE reads in TRACK", tag, reads));
    end
    source_on[0] = 1'b0;
  endtask

  // +lock_in=<n> runs one LOOP2 word with that LOCK_IN, otherwise both
  // words, and +stim_seed=<n> sets the noise seed
  initial begin
    int lock_in;
    void'($value$plusargs("stim_seed=%d", stim_seed));
    if ($value$plusargs("lock_in=%d", lock_in))
      run_link((CH_LOOP2_WORDS[0] & ~(32'hF << LOOP2_LOCK_IN_LSB)) | (32'(lock_in & 15) << LOOP2_LOCK_IN_LSB));
    else foreach (CH_LOOP2_WORDS[i]) run_link(CH_LOOP2_WORDS[i]);
    check_probes();
    finish_test();
  end
endmodule
