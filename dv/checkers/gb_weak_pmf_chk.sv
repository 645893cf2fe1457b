// Assertions on the weak search's pair queue, code loads and point writes
module gb_weak_pmf_chk (
    input logic clk,
    input logic rst_n,
    input logic pmf_visit_start,
    input logic pmf_prompt_valid,
    input logic pmf_pair,
    input logic pmf_running,
    input logic pmf_waiting,
    input logic pmf_last_step,
    input logic pmf_code_req,
    input logic [5:0] pmf_cleft,
    input logic pmf_bit_done,
    input logic pmf_done_half,
    input logic pmf_zero_run,
    input logic pmf_zero_half,
    input logic pmf_wr_valid,
    input logic pmf_wr_block
);

  // Pairs come at least 26 cycles apart, as the channel gives prompt strobes
  // in WEAK_SEARCH, where no slew takes effect
  localparam int PAIR_GAP = 26;
  int since_prompt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_prompt <= PAIR_GAP;
    else if (pmf_prompt_valid) since_prompt <= 1;
    else if (since_prompt < PAIR_GAP) since_prompt <= since_prompt + 1;
  end

  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pmf_pair |-> since_prompt >= PAIR_GAP)
  else $error("pair %0d cycles after the prompt strobe before it", since_prompt);

  // pair queue of one running and one waiting entry
  a_pair_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (pmf_pair && pmf_running && !pmf_last_step) |-> !pmf_waiting);

  // every code load ends before the next one is asked for
  a_code_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (pmf_code_req && !pmf_visit_start) |-> (pmf_cleft == 6'd0));

  // A finished bit goes to its transforms, so the zero padding of its half
  // must be written by then.
  a_padding_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pmf_bit_done |-> !(pmf_zero_run && (pmf_zero_half == pmf_done_half)));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pmf_bit_done |=> !pmf_bit_done);
  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) pmf_wr_valid |-> !pmf_wr_block);

endmodule

bind gb_weak_pmf gb_weak_pmf_chk u_weak_pmf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pmf_visit_start(pmf_visit_start),
    .pmf_prompt_valid(pmf_prompt_valid),
    .pmf_pair(pmf_pair),
    .pmf_running(pmf_running),
    .pmf_waiting(pmf_waiting),
    .pmf_last_step(pmf_last_step),
    .pmf_code_req(pmf_code_req),
    .pmf_cleft(pmf_cleft),
    .pmf_bit_done(pmf_bit_done),
    .pmf_done_half(pmf_done_half),
    .pmf_zero_run(pmf_zero_run),
    .pmf_zero_half(pmf_zero_half),
    .pmf_wr_valid(pmf_wr_valid),
    .pmf_wr_block(pmf_wr_block)
);
