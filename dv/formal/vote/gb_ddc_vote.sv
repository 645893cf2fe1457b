// Upsets of the voted registers of gb_ddc, one copy in any cycle
module gb_ddc_vote (
    input logic upset_a,
    input logic upset_b,
    input logic upset_c,
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic [9:0] adc_data,
    input logic [31:0] reg_if_fcw,
    input logic [1:0] seq_dop_owner,
    input logic fqa_dop_add_valid,
    input logic [31:0] fqa_dop_delta,
    input logic loop_dop_wr_valid,
    input logic [31:0] loop_dop_word,
    input logic seq_dop_set_valid,
    input logic [31:0] seq_dop_set_word,
    input logic weak_dop_set_valid,
    input logic [31:0] weak_dop_set_word,
    input logic trk_early_stb,
    input logic trk_prompt_stb,
    input logic trk_late_stb
);

  logic ddc_early_valid;
  logic [17:0] ddc_early_i;
  logic [17:0] ddc_early_q;
  logic ddc_prompt_valid;
  logic [17:0] ddc_prompt_i;
  logic [17:0] ddc_prompt_q;
  logic ddc_late_valid;
  logic [17:0] ddc_late_i;
  logic [17:0] ddc_late_q;
  logic ddc_fq_valid;
  logic [15:0] ddc_fq_i;
  logic [15:0] ddc_fq_q;
  logic [31:0] ddc_doppler_fcw;
  logic [63:0] ddc_dop_phase;

  gb_ddc u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .adc_data(adc_data),
      .reg_if_fcw(reg_if_fcw),
      .seq_dop_owner(seq_dop_owner),
      .fqa_dop_add_valid(fqa_dop_add_valid),
      .fqa_dop_delta(fqa_dop_delta),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .seq_dop_set_valid(seq_dop_set_valid),
      .seq_dop_set_word(seq_dop_set_word),
      .weak_dop_set_valid(weak_dop_set_valid),
      .weak_dop_set_word(weak_dop_set_word),
      .trk_early_stb(trk_early_stb),
      .trk_prompt_stb(trk_prompt_stb),
      .trk_late_stb(trk_late_stb),
      .ddc_early_valid(ddc_early_valid),
      .ddc_early_i(ddc_early_i),
      .ddc_early_q(ddc_early_q),
      .ddc_prompt_valid(ddc_prompt_valid),
      .ddc_prompt_i(ddc_prompt_i),
      .ddc_prompt_q(ddc_prompt_q),
      .ddc_late_valid(ddc_late_valid),
      .ddc_late_i(ddc_late_i),
      .ddc_late_q(ddc_late_q),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .ddc_dop_phase(ddc_dop_phase)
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
  ) u_dop_cycles (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_ddc_dop_cycles.copy0),
      .copy_b(u_unit.u_ddc_dop_cycles.copy1),
      .copy_c(u_unit.u_ddc_dop_cycles.copy2)
  );

endmodule
