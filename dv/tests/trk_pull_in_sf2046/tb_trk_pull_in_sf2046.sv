// Carrier pull-in at SF 2,046 from +-156 Hz with the loop settings for weak signals
`timescale 1ns / 1ps
module tb_trk_pull_in_sf2046;
  import gb_regs_pkg::*;

  localparam int SEED = 20461;
  localparam int SF = 2046;
  localparam real CHIP_SNR_DB = 0.0;
  localparam real DOPPLER_HZ = 900.0;
  localparam real DOPPLER_RATE = 300.0;
  localparam logic [31:0] REG_TRK = 32'h03FF_001A;
  localparam logic [31:0] REG_LOOP0 = 32'h306C_0140;
  localparam logic [31:0] REG_LOOP1 = 32'h6844_0580;
  localparam logic [31:0] REG_LOOP2 = 32'h30B8_5B6C;
  localparam logic [31:0] REG_LIMITS = REG_CH_LIMITS_RST;

  // 20 Hz from 50 intervals (10.8 million cycles) after PULL_IN, held for
  // 10 intervals, and TRACK within LIMIT_PULL_IN
  localparam real CODE_BOUND = 0.125;
  localparam longint TRACK_LIMIT = -1;
  localparam longint SETTLE_20_LIMIT = -1;
  localparam real BOUND_HZ = 20.0;
  localparam longint CHECK_FROM_TRACK = -1;
  localparam longint CHECK_FROM_PULL_IN = 10800000;
  localparam longint HOLD_CYCLES = 2200000;

  `include "gb_pull_in_body.svh"
endmodule
