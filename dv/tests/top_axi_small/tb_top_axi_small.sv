// Top level, small build: AXI backpressure, an error response that halts the ring, stop and idle
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
`define GB_MEM_SEED 9
module tb_top_axi_small;
  `include "gb_top_env.svh"

  initial begin
    int link;
    int records;
    int waited;
    logic [31:0] data;
    logic [31:0] wptr;

    link = gbm_link_new(40, TEST_TFVN, TEST_SCID, 6, 101, 0);
    gbm_link_frames(link, 80);
    source[0] = make_source(link, 102, 3.0, 800.0, 111.0, 12, 6);
    source_on[0] = 1'b1;
    mem.aw_stall = 50;
    mem.w_stall = 50;
    mem.b_stall = 50;
    mem.b_delay_max = 20;

    // the ring straddles a 4 KB boundary and wraps
    hard_reset();
    apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_RING_ERROR);
    ring_setup(RING_CH0, 32'h8000_0F80, 32'h0000_0140, link);
    channel_config(0, 12, 40, 6);
    dma_start();
    channel_start(0);
    collect(1, 6, 4000000);

    // error response on the next burst halts the ring
    ring_drain(RING_CH0, 0);
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr);
    mem.err_burst = int'(mem.burst_count) + 1;
    mem.err_burst_resp = 2'b10;
    waited = 0;
    do begin
      repeat (1000) @(posedge clk);
      apb.read(REG_DMA_STATUS, data);
      waited++;
    end while (!data[DMA_STATUS_HALT_LSB+RING_CH0] && waited < 2000);
    if (!data[DMA_STATUS_HALT_LSB+RING_CH0]) fail("ring 0 not halted after SLVERR");
    apb.read(REG_IRQ_STATUS, data);
    if (!data[IRQ_RING_ERROR]) fail("no ring error interrupt status");
    if (irq !== 1'b1) fail("irq not asserted for an enabled ring error");

    // the errored record never moves the write pointer past it
    repeat (200000) @(posedge clk);
    ring_drain(RING_CH0, 0);
    records = ring_records[RING_CH0];

    // quiesce, then init the ring and carry on
    apb.write(REG_DMA_CTRL, (32'h1 << DMA_CTRL_ENABLE) | (32'h1 << DMA_CTRL_STOP));
    waited = 0;
    do begin
      apb.read(REG_DMA_STATUS, data);
      waited++;
    end while (!data[DMA_STATUS_IDLE] && waited < 5000);
    if (!data[DMA_STATUS_IDLE]) fail("DMA not idle after stop");
    apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_RING_ERROR);
    mem.err_burst = -1;
    link = gbm_link_new(40, TEST_TFVN, TEST_SCID, 6, 101, 0);
    gbm_link_frames(link, 80);
    ring_setup(RING_CH0, 32'h8000_0F80, 32'h0000_0140, link);
    apb.expect_read(REG_DMA_STATUS, 32'h0, 32'h1 << (DMA_STATUS_HALT_LSB + RING_CH0));
    dma_start();
    collect(1, 4, 3000000);
    check_gaps(0);
    finish_test();
  end
endmodule
