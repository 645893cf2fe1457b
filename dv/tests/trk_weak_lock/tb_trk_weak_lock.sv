// Pull-in and hold at SF 2,046 and -40 dB chip SNR with the settings for -40 dB
`timescale 1ns / 1ps
module tb_trk_weak_lock;
  import gb_regs_pkg::*;

  localparam int SEED = 7;
  localparam int SF = 2046;
  localparam real CHIP_SNR_DB = -40.0;
  localparam real DOPPLER_HZ = 900.0;
  localparam real DOPPLER_RATE = 300.0;
  localparam real RESIDUAL_HZ = 300.0;
  localparam real CODE_OFFSET = 0.25;
  localparam logic [31:0] REG_TRK = 32'h03FF_000D;
  localparam logic [31:0] REG_LOOP0 = 32'h306C_0020;
  localparam logic [31:0] REG_LOOP1 = 32'h6844_0580;
  localparam logic [31:0] REG_LOOP2 = 32'h3366_5B6C;
  localparam logic [31:0] REG_LIMITS = 32'h1010_4040;

  // TRACK within LIMIT_PULL_IN (64, 0.82 s) and held for 40 intervals
  localparam longint HOLD_CYCLES = 8700000;

  `include "gb_weak_lock_body.svh"
endmodule
