// Code pull-in at SF 12 with alternating data, handoffs from -1/2 to -1/4 chip
`timescale 1ns / 1ps
module tb_trk_alt_pull_in_sf12_neg;
  import gb_regs_pkg::*;

  localparam int SEED = 1271;
  localparam int SF = 12;
  localparam int DATA = 0;
  localparam real CHIP_SNR_DB = 30.0;
  localparam real DOPPLER_HZ = 52362.0;
  localparam real RESIDUAL_HZ = 150.0;
  localparam logic [31:0] REG_TRK = REG_CH_TRK_RST;
  localparam logic [31:0] REG_LOOP0 = REG_CH_LOOP0_RST;
  localparam logic [31:0] REG_LOOP1 = REG_CH_LOOP1_RST;
  localparam logic [31:0] REG_LOOP2 = REG_CH_LOOP2_RST;
  localparam logic [31:0] REG_LIMITS = REG_CH_LIMITS_RST;
  localparam int HOLD_INTERVALS = 40;

  // handoff errors (stimulus ahead of the code, in chips), transition
  // positions (-1 for every position) and LOCK_IN values
  localparam real OFFSETS[3] = '{-0.5, -0.375, -0.25};
  localparam int TRANSITIONS[1] = '{-1};
  localparam int LOCK_IN[2] = '{15, 0};

  `include "gb_alt_pull_in_body.svh"
endmodule
