// Top level, small build: sign of the Doppler word and of the code aiding at +800 kHz and -800 kHz
`timescale 1ns / 1ps
`define GB_WATCHDOG 16000000
module tb_top_doppler_sign_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam real RF_HZ = 2.2e9;
  localparam real CHIP_HZ = 3.069e6;
  localparam real FS_HZ = 81.92e6;
  localparam real DOPPLER_BOUND_HZ = 40.0;
  localparam int CODE_PERIOD_CYCLES = 27300;
  localparam int HOLD_PERIODS = 20;
  localparam int SYMBOLS = 512;

  // AID_RATIO for the stimulus's RF carrier, chip rate over carrier times 2^24
  function automatic logic [15:0] aid_ratio();
    return 16'($rtoi(CHIP_HZ / RF_HZ * 16777216.0 + 0.5));
  endfunction

  task automatic doppler_phase(int seed, real doppler_hz, real code_phase);
    bit reached;
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] rate;
    real error_hz;
    real expected_word;
    real expected_rate;
    int probe;
    int symbol_seed;

    $display("phase at %0.0f Hz RF Doppler", doppler_hz);
    symbol_seed = seed + 1000;
    source_on[0] = 1'b0;
    source[0] = make_track_source(seed, 3.0, doppler_hz, 0.0, code_phase, 12, 5, SYMBOLS, symbol_seed);
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];
    source_on[0] = 1'b1;

    hard_reset();
    track_config(0, 12);
    apb.write(ch_reg(0, REG_CH_LOOP2), (REG_CH_LOOP2_RST & 32'hFFFF_0000) | 32'(aid_ratio()));
    channel_start(0);

    wait_state(0, ST_TRACK, 9000000, reached);
    if (!reached) begin
      fail($sformatf("%0.0f Hz: channel 0 did not reach TRACK within 9,000,000 cycles", doppler_hz));
      return;
    end

    // code held against the stimulus for HOLD_PERIODS code periods
    repeat (20000) @(posedge clk);
    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    if (probe < 0) begin
      fail("no code probe on channel 0");
      return;
    end
    truth_max[probe] = 0.0;
    truth_samples[probe] = 0;
    truth_misses[probe] = 0;
    truth_on = 1'b1;
    for (int period = 0; period < HOLD_PERIODS; period++) begin
      repeat (CODE_PERIOD_CYCLES) @(posedge clk);
      read_status(0, status);
      if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_CODE_LOCK])
        fail($sformatf("%0.0f Hz: code period %0d, left TRACK or lost code lock, status 0x%04h", doppler_hz, period,
                       status[13:0]));
    end
    truth_on = 1'b0;
    check_truth(probe, longint'(HOLD_PERIODS) * CODE_PERIOD_CYCLES / 2);

    // The IF alias is inverted, so the word is -f * 2^32 / fs, and the aiding
    // subtracts W * AID_RATIO, which speeds the code for positive RF Doppler.
    repeat (170000) @(posedge clk);
    check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
    apb.read(ch_reg(0, REG_CH_DOPPLER), word);
    apb.read(ch_reg(0, REG_CH_CODE_RATE), rate);
    expected_word = -doppler_hz * 4294967296.0 / FS_HZ;
    expected_rate = doppler_hz * CHIP_HZ / RF_HZ * 4294967296.0 / FS_HZ;
    $display("CH_DOPPLER %0d (expected %0.0f, %0.1f Hz off), CH_CODE_RATE %0d (expected %0.0f)", $signed(word),
             expected_word, error_hz, $signed(rate), expected_rate);
    if ((doppler_hz > 0.0) != ($signed(word) < 0))
      fail($sformatf("%0.0f Hz: CH_DOPPLER 0x%08h has the wrong sign", doppler_hz, word));
    if ((doppler_hz > 0.0) != ($signed(rate) > 0))
      fail($sformatf("%0.0f Hz: CH_CODE_RATE 0x%08h has the wrong sign", doppler_hz, rate));
    if (real'($signed(rate)) > expected_rate * 1.05 + 1.0 && expected_rate > 0.0 ||
        real'($signed(rate)) < expected_rate * 0.95 - 1.0 && expected_rate > 0.0 ||
        real'($signed(rate)) < expected_rate * 1.05 - 1.0 && expected_rate < 0.0 ||
        real'($signed(rate)) > expected_rate * 0.95 + 1.0 && expected_rate < 0.0)
      fail($sformatf("%0.0f Hz: CH_CODE_RATE %0d is more than 5 %% from the code Doppler %0.0f", doppler_hz,
                     $signed(rate), expected_rate));
    read_status(0, status);
    if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
      fail($sformatf("%0.0f Hz: TRACK or lock lost by the end, status 0x%04h", doppler_hz, status[13:0]));
    check_probes();
  endtask

  initial begin
    if (aid_ratio() != 16'd23404) fail($sformatf("AID_RATIO %0d for 2.2 GHz, the spec gives 23,404", aid_ratio()));
    doppler_phase(801, 800.0e3, 321.37);
    doppler_phase(802, -800.0e3, 612.5);
    finish_test();
  end
endmodule
