// Pull-in from a weak-search handoff and hold at SF 2,046 and -40 dB chip SNR
`timescale 1ns / 1ps
module tb_trk_weak_lock;
  import gb_regs_pkg::*;

  localparam int SEED = 7;
  localparam int SF = 2046;
  localparam real CHIP_SNR_DB = -40.0;
  localparam real DOPPLER_HZ = 900.0;
  localparam real DOPPLER_RATE = 300.0;
  localparam real RESIDUAL_HZ = -750.0;
  localparam real CODE_OFFSET = -0.5;
  localparam logic [31:0] REG_TRK = 32'h02AA_000D;
  localparam logic [31:0] REG_LOOP0 = 32'h306C_0020;
  localparam logic [31:0] REG_LOOP1 = 32'h6844_0580;
  localparam logic [31:0] REG_LOOP2 = 32'h3366_5B6C;
  localparam logic [31:0] REG_LIMITS = 32'h1010_4080;

  // half a bin and half a chip off, TRACK within LIMIT_PULL_IN (128, 1.64 s)
  // and held for about 60 intervals
  localparam longint HOLD_CYCLES = 8700000;

  `include "gb_weak_lock_body.svh"
endmodule
