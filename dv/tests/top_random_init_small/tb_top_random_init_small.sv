// Top level, small build: the SF 12 chain from a random initial state of every register
`timescale 1ns / 1ps
`define GB_WATCHDOG 7000000
`define GB_MEM_SEED 10
module tb_top_random_init_small;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 16;

  // The random start of every flop and memory comes from the run option that
  // the test runner passes to every test with the test's seed (tools/flow.mk).
  // Outputs are sampled before the first reset to show the option is in
  // effect, because without it they start unknown and the test proves nothing.
  initial begin
    #1;
    if ($isunknown({irq, dac_i, dac_q, awvalid, wvalid, bready}))
      fail($sformatf("outputs unknown before reset (irq %b, awvalid %b, wvalid %b), so the start is not random",
                     irq, awvalid, wvalid));
  end

  initial begin
    int link;
    #2;
    if (gbm_selftest() != 0) fail("model self-test failed");
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, 11, 100);
    gbm_link_frames(link, 60);
    source[0] = make_source(link, 23, 3.0, -900.0, 3.5, 12, 8);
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
