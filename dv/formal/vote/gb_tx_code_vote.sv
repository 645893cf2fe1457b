// Upsets of the voted registers of gb_tx_code, one copy in any cycle
module gb_tx_code_vote (
    input logic upset_a,
    input logic upset_b,
    input logic upset_c,
    input logic clk,
    input logic rst_n,
    input logic tx_clear,
    input logic reg_slave_en,
    input logic reg_slave_ch,
    input logic [31:0] reg_code_fcw,
    input logic [9:0] reg_g1_taps,
    input logic [9:0] reg_g2_taps,
    input logic [9:0] reg_g1_init,
    input logic [9:0] reg_g2_init,
    input logic [9:0] trk_code_chip,
    input logic [31:0] trk_code_frac,
    input logic seq_track,
    input logic loop_code_lock
);

  logic tx_chip_next;
  logic tx_epoch_next;
  logic tx_code_bit;
  logic [9:0] tx_code_chip;
  logic [31:0] tx_code_frac;
  logic [31:0] tx_code_epoch;
  logic tx_slaved;
  logic tx_steering;

  gb_tx_code u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .tx_clear(tx_clear),
      .reg_slave_en(reg_slave_en),
      .reg_slave_ch(reg_slave_ch),
      .reg_code_fcw(reg_code_fcw),
      .reg_g1_taps(reg_g1_taps),
      .reg_g2_taps(reg_g2_taps),
      .reg_g1_init(reg_g1_init),
      .reg_g2_init(reg_g2_init),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .seq_track(seq_track),
      .loop_code_lock(loop_code_lock),
      .tx_chip_next(tx_chip_next),
      .tx_epoch_next(tx_epoch_next),
      .tx_code_bit(tx_code_bit),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .tx_steering(tx_steering)
  );

  // reset first, then at most one copy upset in any cycle
  logic started = 1'b0;
  logic [2:0] upset_q;

  always @(posedge clk) begin
    started <= 1'b1;
    upset_q <= {upset_c, upset_b, upset_a};
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume ({2'd0, upset_a} + {2'd0, upset_b} + {2'd0, upset_c} <= 3'd1);
  end

  gb_vote_copies #(
      .W(32)
  ) u_hold_rate (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_tx_hold_rate.copy0),
      .copy_b(u_unit.u_tx_hold_rate.copy1),
      .copy_c(u_unit.u_tx_hold_rate.copy2)
  );

  gb_vote_copies #(
      .W(1)
  ) u_hold_valid (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_tx_hold_valid.copy0),
      .copy_b(u_unit.u_tx_hold_valid.copy1),
      .copy_c(u_unit.u_tx_hold_valid.copy2)
  );

  gb_vote_copies #(
      .W(32)
  ) u_epoch (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_tx_epoch.copy0),
      .copy_b(u_unit.u_tx_epoch.copy1),
      .copy_c(u_unit.u_tx_epoch.copy2)
  );

endmodule
