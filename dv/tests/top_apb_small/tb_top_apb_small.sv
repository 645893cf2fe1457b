// Top level, small build: reset values and an access in the first cycle after reset
`timescale 1ns / 1ps
`define GB_WATCHDOG 20000
module tb_top_apb_small;
  `include "gb_top_env.svh"

  initial begin
    logic [31:0] data;
    bit slverr;
    hard_reset();

    // first cycle after reset
    apb.transfer(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
    if (data !== REG_ID_VALUE || slverr) fail($sformatf("ID read 0x%08h after reset", data));

    apb.expect_read(REG_IF_FCW, REG_IF_FCW_RST);
    apb.expect_read(REG_CODE_FCW, REG_CODE_FCW_RST);
    apb.expect_read(ch_reg(0, REG_CH_SF), REG_CH_SF_RST);
    apb.expect_read(ch_reg(0, REG_CH_FRAME), REG_CH_FRAME_RST);
    apb.expect_read(ch_reg(0, REG_CH_AOS), REG_CH_AOS_RST);


    finish_test();
  end
endmodule
