// Top level, large build: soft reset of one channel while the other delivers frames
`timescale 1ns / 1ps
`define GB_WATCHDOG 14000000
`define GB_MEM_SEED 8
module tb_top_soft_reset_large;
  `include "gb_top_env.svh"

  initial begin
    int link[2];
    int matched_before;
    int waited;
    logic [31:0] data;

    // The stimulus replays its symbols from the start once they run out, and
    // the replayed frames are repeats to the scoreboard. At SF 12 a frame of 320
    // symbols lasts about 102,500 cycles, so 140 frames outlast the watchdog.
    link[0] = gbm_link_new(16, TEST_TFVN, TEST_SCID, 1, 91, 0);
    link[1] = gbm_link_new(16, TEST_TFVN, TEST_SCID, 2, 92, 0);
    gbm_link_frames(link[0], 140);
    gbm_link_frames(link[1], 140);
    source[0] = make_source(link[0], 93, 3.0, 2000.0, 50.0, 12, 2);
    source[1] = make_source(link[1], 94, 3.0, -1500.0, 700.0, 12, 4);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.aw_stall = 20;
    mem.b_delay_max = 6;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link[0]);
    ring_setup(RING_CH1, 32'h8000_1000, 32'h0000_0400, link[1]);
    channel_config(0, 12, 16, 1);
    channel_config(1, 12, 16, 2);
    dma_start();
    channel_start(0);
    channel_start(1);
    collect(3, 2, 5500000);

    // mid-frame soft reset of channel 1
    repeat (30000) @(posedge clk);
    matched_before = gbm_sb_matched(link[0]);
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_SRST));
    waited = 0;
    do begin
      apb.read(ch_reg(1, REG_CH_STATUS), data);
      waited++;
    end while (!data[CH_STATUS_SRST_ACK] && waited < 1000);
    if (!data[CH_STATUS_SRST_ACK]) fail("no soft reset acknowledge on channel 1");
    if (data[2:0] != 3'd0) fail($sformatf("channel 1 in state %0d during soft reset", data[2:0]));

    // channel 0 carries on without a gap while channel 1 is held
    collect(1, matched_before + 2, 800000);
    ring_drain(RING_CH1, 1);
    check_gaps(0);
    check_gaps(1);

    // release and reacquire, with a fresh scoreboard for channel 1
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE));
    link[1] = gbm_link_new(16, TEST_TFVN, TEST_SCID, 2, 92, 0);
    gbm_link_frames(link[1], 140);
    ring_link[RING_CH1] = link[1];
    collect(3, gbm_sb_matched(link[0]) + 2, 4000000);
    check_gaps(0);
    check_gaps(1);
    finish_test();
  end
endmodule
