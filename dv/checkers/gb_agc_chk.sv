// Assertions of the AGC, bound into every instance
module gb_agc_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic reg_agc_manual,
    input logic ddc_early_valid,
    input logic ddc_prompt_valid,
    input logic ddc_late_valid,
    input logic agc_early_valid,
    input logic agc_prompt_valid,
    input logic agc_late_valid,
    input logic agc_last_s1,
    input logic [11:0] agc_gain
);

  wire active = rst_n && !reg_srst;

  // One code per dump, one cycle later
  early_pass :
  assert property (@(posedge clk) disable iff (!active) ddc_early_valid |=> agc_early_valid || reg_srst)
  else $error("early dump not quantized");

  prompt_pass :
  assert property (@(posedge clk) disable iff (!active) ddc_prompt_valid |=> agc_prompt_valid || reg_srst)
  else $error("prompt dump not quantized");

  late_pass :
  assert property (@(posedge clk) disable iff (!active) ddc_late_valid |=> agc_late_valid || reg_srst)
  else $error("late dump not quantized");

  no_extra_code :
  assert property (@(posedge clk) disable iff (!active)
      !(ddc_early_valid || ddc_prompt_valid || ddc_late_valid) |=>
      !(agc_early_valid || agc_prompt_valid || agc_late_valid) || reg_srst)
  else $error("code without a dump");

  // Gain moves only at window ends or by hand
  gain_at_window_end :
  assert property (@(posedge clk) disable iff (!active) !agc_last_s1 && !reg_agc_manual |=> $stable(
      agc_gain
  ) || reg_srst)
  else $error("gain changed inside a window");

  gain_range :
  assert property (@(posedge clk) disable iff (!active)
      agc_last_s1 && !reg_agc_manual |=> agc_gain != 12'd0 || reg_srst || reg_agc_manual)
  else $error("gain rule gave zero");

endmodule

bind gb_agc gb_agc_chk u_gb_agc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .reg_agc_manual(reg_agc_manual),
    .ddc_early_valid(ddc_early_valid),
    .ddc_prompt_valid(ddc_prompt_valid),
    .ddc_late_valid(ddc_late_valid),
    .agc_early_valid(agc_early_valid),
    .agc_prompt_valid(agc_prompt_valid),
    .agc_late_valid(agc_late_valid),
    .agc_last_s1(agc_last_s1),
    .agc_gain(agc_gain)
);
