// Top level, small build: measurement records through rate switches and reacquisition
`timescale 1ns / 1ps
`define GB_WATCHDOG 16000000
module tb_top_meas_rate_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"

  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 2401;
  localparam int PERIOD = 40960;
  localparam int DUMP_SHIFT_LSB = 24;

  initial begin
    bit reached;
    logic [31:0] data;
    int state;
    int tracking_before;

    source[0] = make_track_source(241, 0.0, 1500.0, 0.0, 101.8, 24, 9, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    chan_dop_hz[0] = 1500.0;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];

    // the first APB access after reset reads the measurement state
    hard_reset();
    apb.expect_read(REG_MEAS_SEQ, 32'h0);
    apb.expect_read(REG_MEAS_DROP_CNT, 32'h0);
    apb.expect_read(REG_MEAS_SNAP0 + 12'd4, 32'h0);
    apb.expect_read(REG_MEAS_SNAP16 + 12'd8, 32'h0);
    apb.expect_read(REG_MEAS_PERIOD, REG_MEAS_PERIOD_RST);

    // six records fit a ring of 544 bytes, so the records wrap past its end
    meas_ring_setup(32'h3000_0000, 32'd544);
    dma_start();
    apb.write(REG_MEAS_PERIOD, 32'(PERIOD));
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    meas_period_expected = PERIOD;
    track_config(0, 12);
    channel_start(0);
    meas_wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) fail("channel 0 did not reach TRACK within 5,000,000 cycles");
    meas_drain();

    // records in TRACK at SF 12, then across the switch to SF 24
    meas_run(200000);
    tracking_before = meas_records_tracking;
    apb.write(ch_reg(0, REG_CH_SF), sf_word(24));
    apb.write(ch_reg(0, REG_CH_LOOP0), LOOP0_DEFAULT | (32'd1 << DUMP_SHIFT_LSB));
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    meas_run(500000);
    channel_state(0, state);
    if (state != ST_TRACK) fail($sformatf("channel left TRACK across the rate switch (state %0d)", state));
    if (meas_records_tracking - tracking_before < 10)
      fail($sformatf("%0d records in TRACK across the rate switch", meas_records_tracking - tracking_before));

    // the signal goes; records go on while the channel reacquires
    swap_source(0, make_noise_source(242), 0.0, 0.0, 1'b0);
    do begin
      meas_run(20000);
      channel_state(0, state);
    end while (state == ST_TRACK && cycle < 9000000);
    if (state == ST_TRACK) fail("channel still in TRACK long after the signal went");

    // another signal at another rate and Doppler, committed while reacquiring
    apb.write(ch_reg(0, REG_CH_SF), sf_word(12));
    apb.write(ch_reg(0, REG_CH_LOOP0), LOOP0_DEFAULT);
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    truth_on = 1'b0;
    begin
      chandle h;
      h = make_track_source(243, 3.0, -2200.0, 0.0, 640.3, 12, 5, SYMBOLS, SYMBOL_SEED + 1);
      truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = h;
      swap_source(0, h, -2200.0, 0.0);
    end
    tracking_before = meas_records_tracking;
    reached = 1'b0;
    for (int i = 0; i < 300 && !reached; i++) begin
      meas_run(20000);
      channel_state(0, state);
      reached = state == ST_TRACK;
    end
    if (!reached) fail("channel did not reacquire the second signal");
    meas_run(300000);
    if (meas_records_tracking - tracking_before < 5)
      fail($sformatf("%0d records in TRACK after reacquisition", meas_records_tracking - tracking_before));

    apb.read(REG_MEAS_DROP_CNT, data);
    if (data != 0) fail($sformatf("MEAS_DROP_CNT %0d with the DMA keeping up", data));
    if (meas_records_checked < 8 * 544 / MEAS_RECORD_BYTES)
      fail($sformatf("only %0d records, the ring did not wrap often", meas_records_checked));
    if (meas_carrier_pairs < 20) fail($sformatf("only %0d record pairs compared with the carrier", meas_carrier_pairs));
    meas_report();
    check_probes();
    finish_test();
  end
endmodule
