// Code pull-in at SF 12 with random data, as a reference for the alternating-data tests
`timescale 1ns / 1ps
module tb_trk_rand_pull_in_sf12;
  import gb_regs_pkg::*;

  localparam int SEED = 1571;
  localparam int SF = 12;
  localparam int DATA = 1;
  localparam real CHIP_SNR_DB = 30.0;
  localparam real DOPPLER_HZ = 52362.0;
  localparam real RESIDUAL_HZ = 150.0;
  localparam logic [31:0] REG_TRK = REG_CH_TRK_RST;
  localparam logic [31:0] REG_LOOP0 = REG_CH_LOOP0_RST;
  localparam logic [31:0] REG_LOOP1 = REG_CH_LOOP1_RST;
  localparam logic [31:0] REG_LOOP2 = REG_CH_LOOP2_RST;
  localparam logic [31:0] REG_LIMITS = REG_CH_LIMITS_RST;
  localparam int HOLD_INTERVALS = 40;

  // handoff errors (stimulus ahead of the code, in chips), positions of the
  // symbol boundaries, and LOCK_IN values
  localparam real OFFSETS[2] = '{-0.5, 0.5};
  localparam int TRANSITIONS[2] = '{0, 6};
  localparam int LOCK_IN[2] = '{15, 0};

  `include "gb_alt_pull_in_body.svh"
endmodule
