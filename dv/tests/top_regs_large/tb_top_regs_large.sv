// Top level, large build: register map, access types, shadow and commit, interrupts and resets
`timescale 1ns / 1ps
`define GB_WATCHDOG 16000000
module tb_top_regs_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_top_regs_body.svh"

  initial run_register_test();
endmodule
