// Top level, small build: register map, access types, shadow and commit, interrupts and resets
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
module tb_top_regs_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_top_regs_body.svh"

  initial run_register_test();
endmodule
