// Return-link modulator at SF 12
`timescale 1ns / 1ps
`define GB_TX_WATCHDOG 1600000
module tb_tx_frames_sf12;
  `include "gb_tx_unit_env.svh"

  initial begin
    int number;
    int first;

    // the first write is offered in the first cycle tx_wr_ready can be high
    hard_reset();
    if (tx_wr_ready !== 1'b0) fail("tx_wr_ready high in the first cycle after reset");
    write_frame(8, 1, first);
    reg_tx_ctrl[CTRL_ENABLE] <= 1'b1;
    gb_tx_rx_idle_len(probe.rx, 8);

    // the written frame goes first, then idle frames; two more written while
    // idle frames go out fill both slots
    wait_events(1, 1, 200000);
    write_frame(8, 2, number);
    write_frame(8, 3, number);
    repeat (20) @(posedge clk);
    if (tx_wr_ready !== 1'b0) fail("tx_wr_ready high with both slots full");
    if (tx_status[5:4] !== 2'd2) fail($sformatf("TX_STATUS.FRAMES %0d with two frames waiting", tx_status[5:4]));
    // a third frame waits for the first slot to free, and follows at once
    write_frame(8, 4, number);
    wait_events(2, 1, 400000);

    // a commit of a longer frame and a larger SF, then frames of that length
    commit(14, 12);
    write_frame(12, 5, number);
    wait_events(1, 1, 300000);

    // stop in the middle of a frame: the frame ends, then nothing goes out
    repeat (9000) @(posedge clk);
    set_ctrl(CTRL_ENABLE, 1'b0);
    wait_events(0, 1, 200000);
    repeat (2000) @(posedge clk);
    if (tx_chip_on !== 1'b0) fail("chip level on after the stop");
    write_frame(12, 6, number);
    repeat (3000) @(posedge clk);
    set_ctrl(CTRL_ENABLE, 1'b1);
    wait_events(1, 0, 200000);

    // soft reset in the middle of a data frame, with a frame waiting
    write_frame(12, 7, number);
    write_frame(12, 8, number);
    repeat (20000) @(posedge clk);
    set_ctrl(CTRL_SRST, 1'b1);
    repeat (6) @(posedge clk);
    set_ctrl(CTRL_SRST, 1'b0);
    write_frame(12, 9, number);
    wait_events(1, 1, 300000);

    // hard reset in the middle of a frame, and the first write after it
    repeat (15000) @(posedge clk);
    hard_reset(4);
    reg_tx_sf <= 15'd12;
    reg_tx_frame_len <= 11'd8;
    gb_tx_rx_idle_len(probe.rx, 8);
    write_frame(8, 10, number);
    wait_events(1, 1, 200000);
    finish_test(8, 4);
  end
endmodule
