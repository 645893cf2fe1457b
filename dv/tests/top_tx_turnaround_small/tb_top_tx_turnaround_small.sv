// Top level, small build: turnaround ranging near the extreme code Doppler
`timescale 1ns / 1ps
`define GB_WATCHDOG 20000000
module tb_top_tx_turnaround_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"
  `include "gb_tx_top.svh"

  localparam real DOPPLER_HZ = 790.0e3;
  // code phase at sample 0, chosen so that the receive phase is close to the
  // freewheeling return-link phase when the channel first tracks
  localparam real CODE_PHASE = 1011.5;
  localparam int SYMBOLS = 512;
  localparam logic [31:0] TX_RUN = (32'h1 << TX_CTRL_ENABLE) | (32'h1 << TX_CTRL_SLAVE_EN);

  initial begin
    bit reached;
    logic [31:0] data;
    realtime slaved_at;
    realtime switch_at;
    longint unsigned start;

    source[0] = make_track_source(371, 3.0, DOPPLER_HZ, 0.0, CODE_PHASE, 12, 5, SYMBOLS, 3710);
    source_on[0] = 1'b1;
    chan_dop_hz[0] = DOPPLER_HZ;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];

    // the first APB access after reset reads the return link's status
    hard_reset();
    apb.expect_read(REG_TX_STATUS, 32'h0);
    apb.expect_read(REG_TX_CNT_FRAMES, 32'h0);
    apb.expect_read(REG_TX_SF, REG_TX_SF_RST);

    meas_ring_setup(32'h3000_0000, 32'h0000_1000);
    dma_start();
    apb.write(REG_MEAS_PERIOD, 32'd81920);
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    meas_period_expected = 81920;

    // return link at SF 12 with 8-byte frames, slaved to channel 0
    gb_tx_rx_idle_len(tx_rx[0], 8);
    tx_commit(12, 8, TX_RUN);
    tx_write_frame(8, 1);
    tx_write_frame(8, 2);
    tx_write_frame(8, 3);
    apb.read(REG_TX_CNT_REFUSED, data);
    if (int'(data) != tx_refused) fail($sformatf("TX_CNT_REFUSED %0d after %0d refused writes", data, tx_refused));
    if (tx_refused == 0) fail("no write refused with both slots full");

    // uplink acquired from the predicted Doppler
    track_config(0, 12);
    apb.write(ch_reg(0, REG_CH_LOOP2), (REG_CH_LOOP2_RST & 32'hFFFF_0000) | 32'(aid_ratio()));
    apb.write(ch_reg(0, REG_CH_DOP_CENTRE), doppler_word(DOPPLER_HZ));
    channel_start(0);
    meas_wait_state(0, ST_TRACK, 6000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK");
      meas_report();
      tx_report(0, 0);
      finish_test();
    end
    repeat (10) @(posedge clk);
    $display("cycle %0d: TRACK, return-link phase error %0d chips when slaving begins", cycle,
             gb_tx_ref_error_hi(tx_model[0]));

    // the steer at 2^-16 chip a cycle, then the delay held over the run
    start = cycle;
    do begin
      meas_run(20000);
      apb.read(REG_TX_STATUS, data);
    end while (!data[TX_STATUS_SLAVED] && cycle - start < 9000000);
    if (!data[TX_STATUS_SLAVED]) fail("return link not slaved within 9,000,000 cycles of TRACK");
    slaved_at = $realtime;
    meas_run(600000);

    // a commit of a new return-link rate, then of a new channel rate
    switch_at = $realtime;
    tx_commit(24, 8, TX_RUN);
    meas_run(300000);
    apb.write(ch_reg(0, REG_CH_SF), sf_word(12));
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    meas_run(300000);
    apb.read(REG_TX_STATUS, data);
    if (!data[TX_STATUS_SLAVED]) fail("return link not slaved after the commits");

    check_turnaround(slaved_at, switch_at, 1, "slaved");
    check_turnaround(switch_at, $realtime, 1, "across the commits");
    apb.read(REG_TX_CNT_FRAMES, data);
    if (int'(data) != gb_tx_rx_count(tx_rx[0], RX_DATA_OK))
      fail($sformatf("TX_CNT_FRAMES %0d, %0d data frames received", data, gb_tx_rx_count(tx_rx[0], RX_DATA_OK)));
    apb.read(REG_TX_CNT_IDLE, data);
    if (data == 0) fail("TX_CNT_IDLE 0 after idle frames");
    apb.read(REG_IRQ_STATUS, data);
    if (!data[IRQ_TX_SLOT_FREE]) fail("no TX_SLOT_FREE interrupt after data frames were sent");
    meas_report();
    tx_report(3, 2);
    check_probes();
    finish_test();
  end
endmodule
