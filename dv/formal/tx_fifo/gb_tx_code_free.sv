// Return-link code generator for proofs: chip and epoch strobes are free
module gb_tx_code (
    input wire clk,
    input wire rst_n,
    input wire tx_clear,
    input wire reg_slave_en,
    input wire reg_slave_ch,
    input wire [31:0] reg_code_fcw,
    input wire [9:0] reg_g1_taps,
    input wire [9:0] reg_g2_taps,
    input wire [9:0] reg_g1_init,
    input wire [9:0] reg_g2_init,
    input wire [9:0] trk_code_chip,
    input wire [31:0] trk_code_frac,
    input wire seq_track,
    input wire loop_code_lock,
    output wire tx_chip_next,
    output wire tx_epoch_next,
    output wire tx_code_bit,
    output wire [9:0] tx_code_chip,
    output wire [31:0] tx_code_frac,
    output wire [31:0] tx_code_epoch,
    output wire tx_slaved,
    output wire tx_steering
);

  (* anyseq *) reg chip_next;
  (* anyseq *) reg epoch_next;
  (* anyseq *) reg code_bit;

  assign tx_chip_next = chip_next;
  assign tx_epoch_next = epoch_next && chip_next;
  assign tx_code_bit = code_bit;
  assign tx_code_chip = 10'd0;
  assign tx_code_frac = 32'd0;
  assign tx_code_epoch = 32'd0;
  assign tx_slaved = 1'b0;
  assign tx_steering = 1'b0;

endmodule
