// Top level, large build: hard reset in the middle of a burst, with the memory reset alongside
`timescale 1ns / 1ps
`define GB_WATCHDOG 14000000
`define GB_MEM_SEED 7
module tb_top_hard_reset_large;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 60;

  task automatic start_all(int link0, int link1, logic [31:0] base);
    ring_setup(RING_CH0, base, 32'h0000_0400, link0);
    ring_setup(RING_CH1, base + 32'h1000, 32'h0000_0400, link1);
    channel_config(0, 12, FRAME_LEN, 1);
    channel_config(1, 12, FRAME_LEN, 2);
    dma_start();
    channel_start(0);
    channel_start(1);
  endtask

  initial begin
    int link[2];
    logic [31:0] data;
    bit slverr;
    int waited;

    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 71, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 72, 0);
    gbm_link_frames(link[0], 40);
    gbm_link_frames(link[1], 40);
    source[0] = make_source(link[0], 81, 3.0, 1000.0, 5.0, 12, 1);
    source[1] = make_source(link[1], 82, 3.0, -3000.0, 600.0, 12, 7);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.w_stall = 30;

    hard_reset();
    start_all(link[0], link[1], 32'h8000_0000);
    collect(3, 2, 5500000);

    // wait for a burst with some beats taken, then reset at once
    waited = 0;
    while (!(mem.aw_q.size() != 0 && mem.aw_q[0].beat >= 3 && mem.aw_q[0].len >= 8) && waited < 2000000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 2000000) fail("no burst caught in flight");
    #2 rst_n = 1'b0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // access in the first cycle after reset
    apb.transfer(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
    if (data !== REG_ID_VALUE || slverr) fail($sformatf("ID read 0x%08h in the first cycle after reset", data));
    apb.expect_read(ring_reg(RING_CH0, REG_RING_WPTR), 32'h0);
    apb.expect_read(REG_DMA_CTRL, 32'h0);

    // fresh scoreboards, since the counters were reset too
    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 71, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 72, 0);
    gbm_link_frames(link[0], 40);
    gbm_link_frames(link[1], 40);
    start_all(link[0], link[1], 32'h9000_0000);
    collect(3, 2, 5000000);
    check_gaps(0);
    check_gaps(1);
    finish_test();
  end
endmodule
