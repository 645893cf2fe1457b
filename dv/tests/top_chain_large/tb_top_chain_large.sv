// Top level, large build: both channels at once, at different rates and Doppler
`timescale 1ns / 1ps
`define GB_WATCHDOG 8000000
`define GB_MEM_SEED 5
module tb_top_chain_large;
  `include "gb_top_env.svh"

  initial begin
    int link[2];
    link[0] = gbm_link_new(16, TEST_TFVN, TEST_SCID, 1, 31, 0);
    link[1] = gbm_link_new(12, TEST_TFVN, TEST_SCID, 2, 32, 500);
    gbm_link_frames(link[0], 60);
    gbm_link_frames(link[1], 40);
    source[0] = make_source(link[0], 41, 3.0, 3000.0, 12.0, 12, 3);
    source[1] = make_source(link[1], 42, 3.0, -4200.0, 900.5, 24, 17);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.aw_stall = 25;
    mem.w_stall = 25;
    mem.b_stall = 25;
    mem.b_delay_max = 12;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0200, link[0]);
    ring_setup(RING_CH1, 32'h8000_1F00, 32'h0000_0180, link[1]);
    channel_config(0, 12, 16, 1);
    channel_config(1, 24, 12, 2);
    dma_start();
    channel_start(0);
    channel_start(1);

    collect(3, 3, 7000000);
    check_gaps(0);
    check_gaps(1);
    finish_test();
  end
endmodule
