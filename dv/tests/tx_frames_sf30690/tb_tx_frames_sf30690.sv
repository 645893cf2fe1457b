// Return-link modulator at SF 30,690
`timescale 1ns / 1ps
`define GB_TX_WATCHDOG 6000000
module tb_tx_frames_sf30690;
  `include "gb_tx_unit_env.svh"

  localparam int SYMBOLS = 98;

  initial begin
    int number;
    reg_tx_sf = 15'd30690;

    // We raise the code rate to about 1.3 samples a chip to keep the run
    // short. With +full the whole frame and the idle frame after it go out at
    // the nominal chip rate.
    reg_code_fcw = $test$plusargs("full") ? NOMINAL_FCW : 32'hC000_0000;
    hard_reset();
    gb_tx_rx_idle_len(probe.rx, 8);
    write_frame(8, 13, number);
    reg_tx_ctrl[CTRL_ENABLE] <= 1'b1;
    if ($test$plusargs("full")) begin
      wait_events(1, 1, 400000000);
      finish_test(1, 1);
    end
    while (tx_symbols[0] < SYMBOLS) @(posedge clk);
    if (gb_tx_rx_count(probe.rx, RX_STATE) != RX_IN_FRAME || gb_tx_rx_count(probe.rx, RX_BYTES) < 2)
      fail($sformatf("receiver state %0d with %0d frame bytes after %0d symbols, the marker and 2 bytes expected",
                     gb_tx_rx_count(probe.rx, RX_STATE), gb_tx_rx_count(probe.rx, RX_BYTES), SYMBOLS));
    finish_test(0, 0, 1);
  end
endmodule
