// Assertions of the DDC, bound into every instance
module gb_ddc_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic [1:0] seq_dop_owner,
    input logic fqa_dop_add_valid,
    input logic loop_dop_wr_valid,
    input logic seq_dop_set_valid,
    input logic [31:0] seq_dop_set_word,
    input logic weak_dop_set_valid,
    input logic trk_early_stb,
    input logic trk_prompt_stb,
    input logic trk_late_stb,
    input logic ddc_early_valid,
    input logic ddc_prompt_valid,
    input logic ddc_late_valid,
    input logic ddc_fq_valid,
    input logic [31:0] ddc_doppler_fcw
);

  localparam logic [1:0] OWN_FQA = 2'd1;
  localparam logic [1:0] OWN_LOOP = 2'd2;
  localparam logic [1:0] OWN_WEAK = 2'd3;
  localparam int FQ_PERIOD = 16;

  wire active = rst_n && !reg_srst;

  // Doppler word writers
  fqa_owns_write :
  assert property (@(posedge clk) disable iff (!active) fqa_dop_add_valid |-> seq_dop_owner == OWN_FQA)
  else $error("Doppler step from frequency acquisition while it does not own the word");

  loop_owns_write :
  assert property (@(posedge clk) disable iff (!active) loop_dop_wr_valid |-> seq_dop_owner == OWN_LOOP)
  else $error("Doppler word write from the loop while it does not own the word");

  weak_owns_write :
  assert property (@(posedge clk) disable iff (!active) weak_dop_set_valid |-> seq_dop_owner == OWN_WEAK)
  else $error("Doppler word write from the weak search while it does not own the word");

  word_needs_owner :
  assert property (@(posedge clk) disable iff (!active)
      !((fqa_dop_add_valid && seq_dop_owner == OWN_FQA) || (loop_dop_wr_valid && seq_dop_owner == OWN_LOOP)
        || (weak_dop_set_valid && seq_dop_owner == OWN_WEAK) || seq_dop_set_valid)
      |=> reg_srst || $stable(
      ddc_doppler_fcw
  ))
  else $error("Doppler word changed without an owner write");

  set_alone :
  assert property (@(posedge clk) disable iff (!active) seq_dop_set_valid |-> !fqa_dop_add_valid && !loop_dop_wr_valid && !weak_dop_set_valid)
  else $error("Doppler write from an owner in the cycle of a sequencer set");

  set_applies :
  assert property (@(posedge clk) disable iff (!active)
      seq_dop_set_valid |=> reg_srst || ddc_doppler_fcw == $past(
      seq_dop_set_word
  ))
  else $error("sequencer set did not reach the Doppler word");

  // Dump latency
  early_latency :
  assert property (@(posedge clk) disable iff (!active) trk_early_stb |-> ##4 (ddc_early_valid || reg_srst || !rst_n))
  else $error("early dump missing four cycles after its strobe");

  prompt_latency :
  assert property (@(posedge clk) disable iff (!active) trk_prompt_stb |-> ##4 (ddc_prompt_valid || reg_srst || !rst_n))
  else $error("prompt dump missing four cycles after its strobe");

  late_latency :
  assert property (@(posedge clk) disable iff (!active) trk_late_stb |-> ##4 (ddc_late_valid || reg_srst || !rst_n))
  else $error("late dump missing four cycles after its strobe");

  // Frequency path rate
  int   fq_gap;
  logic fq_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_gap  <= 0;
      fq_seen <= 1'b0;
    end else if (reg_srst) begin
      fq_gap  <= 0;
      fq_seen <= 1'b0;
    end else if (ddc_fq_valid) begin
      fq_gap  <= 1;
      fq_seen <= 1'b1;
    end else begin
      fq_gap <= fq_gap + 1;
    end
  end

  fq_rate :
  assert property (@(posedge clk) disable iff (!active) ddc_fq_valid && fq_seen |-> fq_gap == FQ_PERIOD)
  else $error("frequency path output not 16 cycles after the last one");

endmodule

bind gb_ddc gb_ddc_chk u_gb_ddc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .seq_dop_owner(seq_dop_owner),
    .fqa_dop_add_valid(fqa_dop_add_valid),
    .loop_dop_wr_valid(loop_dop_wr_valid),
    .seq_dop_set_valid(seq_dop_set_valid),
    .seq_dop_set_word(seq_dop_set_word),
    .weak_dop_set_valid(weak_dop_set_valid),
    .trk_early_stb(trk_early_stb),
    .trk_prompt_stb(trk_prompt_stb),
    .trk_late_stb(trk_late_stb),
    .ddc_early_valid(ddc_early_valid),
    .ddc_prompt_valid(ddc_prompt_valid),
    .ddc_late_valid(ddc_late_valid),
    .ddc_fq_valid(ddc_fq_valid),
    .ddc_doppler_fcw(ddc_doppler_fcw)
);
