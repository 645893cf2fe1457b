// Upsets of the voted registers of gb_trk_code, one copy in any cycle
module gb_trk_code_vote (
    input logic upset_a,
    input logic upset_b,
    input logic upset_c,
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic [31:0] reg_code_fcw,
    input logic [9:0] reg_g1_taps,
    input logic [9:0] reg_g2_taps,
    input logic [9:0] reg_g1_init,
    input logic [9:0] reg_g2_init,
    input logic [4:0] reg_spacing,
    input logic seq_half_chip,
    input logic loop_code_valid,
    input logic [31:0] loop_code_offset,
    input logic seq_slew_valid,
    input logic [10:0] seq_slew_chips,
    input logic [7:0] seq_slew_frac,
    input logic seq_abort,
    input logic srch_code_req,
    input logic [9:0] srch_code_start
);

  logic trk_early_stb;
  logic trk_prompt_stb;
  logic trk_late_stb;
  logic [9:0] trk_early_chip;
  logic trk_early_code;
  logic [9:0] trk_prompt_chip;
  logic trk_prompt_code;
  logic [9:0] trk_late_chip;
  logic trk_late_code;
  logic trk_code_valid;
  logic trk_code_bit;
  logic [9:0] trk_code_chip;
  logic [31:0] trk_code_frac;
  logic [31:0] trk_code_epoch;

  gb_trk_code u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .reg_code_fcw(reg_code_fcw),
      .reg_g1_taps(reg_g1_taps),
      .reg_g2_taps(reg_g2_taps),
      .reg_g1_init(reg_g1_init),
      .reg_g2_init(reg_g2_init),
      .reg_spacing(reg_spacing),
      .seq_half_chip(seq_half_chip),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(seq_slew_chips),
      .seq_slew_frac(seq_slew_frac),
      .seq_abort(seq_abort),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .trk_early_stb(trk_early_stb),
      .trk_prompt_stb(trk_prompt_stb),
      .trk_late_stb(trk_late_stb),
      .trk_early_chip(trk_early_chip),
      .trk_early_code(trk_early_code),
      .trk_prompt_chip(trk_prompt_chip),
      .trk_prompt_code(trk_prompt_code),
      .trk_late_chip(trk_late_chip),
      .trk_late_code(trk_late_code),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .trk_code_epoch(trk_code_epoch)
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
  ) u_epoch (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_trk_epoch.copy0),
      .copy_b(u_unit.u_trk_epoch.copy1),
      .copy_c(u_unit.u_trk_epoch.copy2)
  );

endmodule
