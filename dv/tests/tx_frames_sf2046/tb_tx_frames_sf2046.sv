// Return-link modulator at SF 2,046
`timescale 1ns / 1ps
`define GB_TX_WATCHDOG 3600000
module tb_tx_frames_sf2046;
  `include "gb_tx_unit_env.svh"

  initial begin
    int number;
    reg_tx_sf = 15'd2046;

    // We raise the code rate to about two samples a chip to keep the run
    // short, and start the Gold code from other than its reset states.
    reg_code_fcw = 32'h7FF0_0000;
    reg_tx_code_init = 32'h0123_02A5;
    hard_reset();
    gb_tx_rx_idle_len(probe.rx, 8);
    write_frame(8, 11, number);
    reg_tx_ctrl[CTRL_ENABLE] <= 1'b1;
    wait_events(1, 0, 1000000);
    repeat (300000) @(posedge clk);
    write_frame(8, 12, number);
    wait_events(1, 1, 1800000);
    finish_test(2, 1);
  end
endmodule
