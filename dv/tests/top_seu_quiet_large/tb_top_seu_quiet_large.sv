// Top level, large build: every unit busy without injection raises no upset event
`timescale 1ns / 1ps
`define GB_WATCHDOG 2000000000
`define GB_MEM_SEED 21
module tb_top_seu_quiet_large;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 20;

  // +quiet_cycles=N makes the run after lock N cycles long, with a watchdog
  // that grows with it
  longint unsigned run_cycles = 4000000;

  initial begin
    void'($value$plusargs("quiet_cycles=%d", run_cycles));
    repeat (run_cycles + 10000000) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", run_cycles + 10000000);
  end

  initial begin
    int link[2];
    longint unsigned start;
    logic [31:0] data;

    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 211, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 212, 0);
    gbm_link_frames(link[0], 40 + int'(run_cycles / 100000));
    gbm_link_frames(link[1], 40 + int'(run_cycles / 100000));
    source[0] = make_source(link[0], 213, 3.0, 1900.0, 420.0, 12, 5);
    source[1] = make_source(link[1], 214, 3.0, -3100.0, 95.25, 12, 2);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.aw_stall = 25;
    mem.w_stall = 25;
    mem.b_stall = 20;
    mem.b_delay_max = 8;

    // both channels, periodic measurements and a slaved return link
    hard_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0800, link[0]);
    seu_ring_setup(RING_CH1, 32'h8000_2000, 32'h0000_0800, link[1]);
    channel_config(0, 12, FRAME_LEN, 1);
    channel_config(1, 12, FRAME_LEN, 2);
    apb.write(REG_MEAS_PERIOD, 32'h0001_0000);
    apb.write(REG_MEAS_CTRL, 32'h1);
    apb.write(REG_TX_CTRL, (32'h1 << 0) | (32'h1 << 3));
    dma_start();
    channel_start(0);
    channel_start(1);
    collect(3, 2, 6000000);

    start = cycle;
    while (cycle - start < run_cycles) begin
      repeat (200000) @(posedge clk);
      seu_drain_all();
      seu_expect_clean($sformatf("cycle %0d", cycle));
    end
    collect(1, gbm_sb_matched(link[0]) + 1, 1000000);
    collect(2, gbm_sb_matched(link[1]) + 1, 1000000);
    check_gaps(0);
    check_gaps(1);
    apb.read(REG_TX_STATUS, data);
    if (data[1:0] == 2'b00) fail("the return link never slaved");
    seu_expect_clean("end of the run");
    $display("%0d cycles after lock without an upset event", cycle - start);
    finish_test();
  end
endmodule
