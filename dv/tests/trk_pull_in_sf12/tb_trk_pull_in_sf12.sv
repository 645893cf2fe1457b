// Carrier pull-in at SF 12 from +-156 Hz with the reset loop settings
`timescale 1ns / 1ps
module tb_trk_pull_in_sf12;
  import gb_regs_pkg::*;

  localparam int SEED = 1561;
  localparam int SF = 12;
  localparam real CHIP_SNR_DB = 0.0;
  localparam real DOPPLER_HZ = 4000.0;
  localparam real DOPPLER_RATE = 300.0;
  localparam logic [31:0] REG_TRK = REG_CH_TRK_RST;
  localparam logic [31:0] REG_LOOP0 = REG_CH_LOOP0_RST;
  localparam logic [31:0] REG_LOOP1 = REG_CH_LOOP1_RST;
  localparam logic [31:0] REG_LOOP2 = REG_CH_LOOP2_RST;
  localparam logic [31:0] REG_LIMITS = REG_CH_LIMITS_RST;

  // TRACK within 270 intervals (692,000 cycles) and 20 Hz from 261
  // intervals (670,000 cycles) after PULL_IN, and 40 Hz from 250,000 cycles
  // after TRACK, held for 5 ms
  localparam longint TRACK_LIMIT = 692000;
  localparam longint SETTLE_20_LIMIT = 670000;
  localparam real CODE_BOUND = 0.125;
  localparam real BOUND_HZ = 40.0;
  localparam longint CHECK_FROM_TRACK = 250000;
  localparam longint CHECK_FROM_PULL_IN = -1;
  localparam longint HOLD_CYCLES = 400000;

  `include "gb_pull_in_body.svh"
endmodule
