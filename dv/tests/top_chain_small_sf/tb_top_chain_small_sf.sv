// Top level, small build: ADC samples to frames in memory at a high spreading factor
`timescale 1ns / 1ps
`define GB_WATCHDOG 21000000
`define GB_MEM_SEED 4
module tb_top_chain_small_sf;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 8;
  localparam int SF = 256;

  initial begin
    int link;
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 9, 12, 7);
    gbm_link_frames(link, 12);
    source[0] = make_source(link, 22, -6.0, -1800.0, 77.5, SF, 130);
    source_on[0] = 1'b1;
    mem.aw_stall = 10;
    mem.w_stall = 10;

    hard_reset();
    ring_setup(RING_CH0, 32'h4000_0000, 32'h0000_0100, link);
    channel_config(0, SF, FRAME_LEN, 9);
    dma_start();
    channel_start(0);

    // TRACK comes at about 5.7 million cycles, after a lock balance of 64
    // intervals of 2,048 chips. Node sync may need two windows of 256 steps
    // (1,024 symbols, 7 million cycles) and each frame is 192 symbols, so two
    // frames can take until about 17 million cycles.
    collect(1, 2, 19000000, 100000);
    check_gaps(0);
    finish_test();
  end
endmodule
