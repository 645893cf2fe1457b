// Code pull-in at SF 60 with alternating data and dumps on the symbol boundaries
`timescale 1ns / 1ps
module tb_trk_alt_pull_in_sf60;
  import gb_regs_pkg::*;

  localparam int SEED = 6071;
  localparam int SF = 60;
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
  // positions around mid-symbol and at the boundary, and LOCK_IN values
  localparam real OFFSETS[2] = '{-0.5, 0.5};
  localparam int TRANSITIONS[7] = '{0, 24, 26, 28, 30, 32, 34};
  localparam int LOCK_IN[1] = '{15};

  `include "gb_alt_pull_in_body.svh"
endmodule
