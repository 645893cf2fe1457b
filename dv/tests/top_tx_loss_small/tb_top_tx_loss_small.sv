// Top level, small build: uplink loss while the return link is slaved
`timescale 1ns / 1ps
`define GB_WATCHDOG 24000000
module tb_top_tx_loss_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"
  `include "gb_tx_top.svh"

  localparam real DOPPLER_HZ = -25.0e3;
  localparam real CODE_PHASE = 0.5;
  localparam int SYMBOLS = 512;
  localparam logic [31:0] TX_RUN = (32'h1 << TX_CTRL_ENABLE) | (32'h1 << TX_CTRL_SLAVE_EN);

  // slave flag in the records against the channel state of the same sample
  int slaved_records = 0;
  int freewheel_records = 0;

  task automatic wait_tx_flag(bit wanted, longint unsigned limit, string what);
    logic [31:0] data;
    longint unsigned start = cycle;
    do begin
      meas_run(20000);
      apb.read(REG_TX_STATUS, data);
    end while (data[TX_STATUS_SLAVED] != wanted && cycle - start < limit);
    if (data[TX_STATUS_SLAVED] != wanted) fail($sformatf("%s: TX_STATUS 0x%08h after %0d cycles", what, data, limit));
    else $display("cycle %0d: %s, TX_STATUS 0x%08h", cycle, what, data);
  endtask

  initial begin
    bit reached;
    int state;
    logic [31:0] data;
    logic [31:0] unused;
    bit slverr;
    realtime slaved_at;
    realtime lost_at;
    realtime relocked_at;
    longint steer_before;
    longint lost_index;

    source[0] = make_track_source(381, 3.0, DOPPLER_HZ, 0.0, CODE_PHASE, 12, 5, SYMBOLS, 3810);
    source_on[0] = 1'b1;
    chan_dop_hz[0] = DOPPLER_HZ;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];

    hard_reset();
    meas_ring_setup(32'h3000_0000, 32'h0000_1000);
    dma_start();
    apb.write(REG_MEAS_PERIOD, 32'd40960);
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    meas_period_expected = 40960;
    gb_tx_rx_idle_len(tx_rx[0], 8);
    tx_commit(12, 8, TX_RUN);
    track_config(0, 12);
    apb.write(ch_reg(0, REG_CH_LOOP2), (REG_CH_LOOP2_RST & 32'hFFFF_0000) | 32'(aid_ratio()));
    apb.write(ch_reg(0, REG_CH_DOP_CENTRE), doppler_word(DOPPLER_HZ));
    channel_start(0);
    meas_wait_state(0, ST_TRACK, 6000000, reached);
    if (!reached) fail("channel 0 did not reach TRACK");
    repeat (10) @(posedge clk);
    $display("cycle %0d: TRACK, return-link phase error %0d chips when slaving begins", cycle,
             gb_tx_ref_error_hi(tx_model[0]));
    wait_tx_flag(1'b1, 9000000, "slaved");
    slaved_at = $realtime;
    meas_run(200000);

    // the uplink goes while slaved: freewheel at the held rate
    lost_index = src_index[0];
    swap_source(0, make_noise_source(382), 0.0, 0.0, 1'b0);
    lost_at = $realtime;
    do begin
      meas_run(20000);
      channel_state(0, state);
    end while (state == ST_TRACK && cycle < 16000000);
    apb.read(REG_TX_STATUS, data);
    if (data[TX_STATUS_SLAVED] || data[TX_STATUS_STEERING])
      fail($sformatf("TX_STATUS 0x%08h with the channel out of TRACK", data));
    tx_write_frame(8, 21);
    meas_run(400000);

    // another uplink, 3.3 chips ahead of where the lost one would be now
    // and 3 kHz away from it
    begin
      chandle h;
      real phase;
      phase = CODE_PHASE + CHIP_HZ * (1.0 + DOPPLER_HZ / RF_HZ) * real'(lost_index + src_index[0] + 2) / FS_HZ + 3.3;
      phase = phase - 1023.0 * $floor(phase / 1023.0);
      h = make_track_source(383, 3.0, DOPPLER_HZ + 3.0e3, 0.0, phase, 12, 7, SYMBOLS, 3830);
      truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = h;
      truth_on = 1'b0;
      swap_source(0, h, DOPPLER_HZ + 3.0e3, 0.0);
    end
    steer_before = tx_steering_cycles[0];
    reached = 1'b0;
    for (int i = 0; i < 300 && !reached; i++) begin
      meas_run(20000);
      channel_state(0, state);
      reached = state == ST_TRACK;
    end
    if (!reached) fail("channel did not reacquire the second uplink");
    wait_tx_flag(1'b1, 12000000, "slaved again");
    relocked_at = $realtime;
    if (tx_steering_cycles[0] == steer_before) fail("no steering cycles between the relock and the slave flag");
    meas_run(200000);
    check_turnaround(slaved_at, lost_at, 1, "first uplink");
    check_turnaround(relocked_at, $realtime, 1, "second uplink");

    // the return link's soft reset: writes refused while it is held, the
    // first write after the release taken
    apb.write(REG_TX_CTRL, TX_RUN | (32'h1 << TX_CTRL_SRST));
    apb.read(REG_TX_STATUS, data);
    if (!data[TX_STATUS_IN_RESET]) fail($sformatf("TX_STATUS 0x%08h in soft reset", data));
    apb.transfer(1'b1, REG_TX_FIFO_DATA, 32'h1234_5678, 4'hF, unused, slverr);
    if (!slverr) fail("a TX_FIFO_DATA write was taken in soft reset");
    apb.write(REG_TX_CTRL, TX_RUN);
    tx_write_frame(8, 22);
    if (tx_refused != 0) fail($sformatf("%0d words refused after the soft reset", tx_refused));
    meas_run(300000);

    foreach (meas_words[i]) begin
      if (i % MEAS_WORDS == MREC_TX_PHASE) begin
        if (meas_words[i][31]) slaved_records++;
        else freewheel_records++;
      end
    end
    $display("records: %0d with the return link slaved, %0d without", slaved_records, freewheel_records);
    if (slaved_records < 5 || freewheel_records < 5) fail("records do not cover both slave states");
    meas_report();
    tx_report(1, 4);
    check_probes();
    finish_test();
  end
endmodule
