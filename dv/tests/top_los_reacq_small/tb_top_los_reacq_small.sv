// Top level, small build: loss of signal mid-frame, then reacquisition at another rate
`timescale 1ns / 1ps
`define GB_WATCHDOG 14000000
`define GB_MEM_SEED 6
module tb_top_los_reacq_small;
  `include "gb_top_env.svh"

  initial begin
    int link_first;
    int link_second;
    int state;
    int drops_before;
    logic [31:0] data;

    link_first = gbm_link_new(16, TEST_TFVN, TEST_SCID, 3, 51, 0);
    link_second = gbm_link_new(12, TEST_TFVN, TEST_SCID, 4, 52, 1000);
    gbm_link_frames(link_first, 60);
    gbm_link_frames(link_second, 60);
    source[0] = make_source(link_first, 61, 3.0, 1500.0, 321.0, 12, 0);
    source[1] = make_source(-1, 62, 3.0, 0.0, 0.0, 12, 0);
    source_on[0] = 1'b1;
    mem.aw_stall = 15;
    mem.w_stall = 15;

    hard_reset();
    ring_setup(RING_CH0, 32'h2000_0000, 32'h0000_0300, link_first);
    channel_config(0, 12, 16, 3);
    dma_start();
    channel_start(0);
    collect(1, 3, 3500000);
    check_gaps(0);

    // The signal goes so that the loss of lock, about 40,000 cycles after the
    // cut, falls near the middle of a frame. A loss of lock while frame sync
    // checks the marker cuts no frame, so the cut is timed from a record
    // reaching memory and not from the poll of collect.
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), data);
    begin
      logic [31:0] wptr;
      do begin
        repeat (1000) @(posedge clk);
        apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr);
      end while (wptr == data && cycle < 6000000);
    end
    repeat (20000) @(posedge clk);
    apb.read(ch_reg(0, REG_CH_CNT_DROP_LOCK), data);
    drops_before = int'(data);
    source[0] = source[1];
    do begin
      repeat (2000) @(posedge clk);
      channel_state(0, state);
    end while (state == 5 && cycle < 12000000);
    if (state == 5) fail("channel still in TRACK long after the signal went");
    apb.read(ch_reg(0, REG_CH_CNT_DROP_LOCK), data);
    if (int'(data) <= drops_before) fail("partial frame at loss of lock was not counted");

    // every record up to now must be a whole frame of the first signal
    ring_drain(RING_CH0, 0);
    check_gaps(0);

    // new rate committed while reacquiring, then the new signal
    apb.write(ch_reg(0, REG_CH_SF), sf_word(24));
    apb.write(ch_reg(0, REG_CH_FRAME), (REG_CH_FRAME_RST & ~32'h7FF) | 32'd12);
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    ring_link[RING_CH0] = link_second;
    source[0] = make_source(link_second, 63, 3.0, -2200.0, 800.0, 24, 9);
    collect(1, 3, 4000000);
    check_gaps(0);
    finish_test();
  end
endmodule
