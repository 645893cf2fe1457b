// Top level, small build: ADC samples to AOS frames in memory at SF 12
`timescale 1ns / 1ps
`define GB_WATCHDOG 7000000
`define GB_MEM_SEED 3
module tb_top_chain_small;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 16;

  initial begin
    int link;
    if (gbm_selftest() != 0) fail("model self-test failed");
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, 11, 100);
    gbm_link_frames(link, 60);
    source[0] = make_source(link, 21, 3.0, 2500.0, 400.25, 12, 5);
    source_on[0] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;
    mem.b_stall = 20;
    mem.b_delay_max = 8;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, 12, FRAME_LEN, 5);
    dma_start();
    channel_start(0);

    collect(1, 4, 6000000);
    check_gaps(0);
    finish_test();
  end
endmodule
