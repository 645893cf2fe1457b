// Ownership and the weak-search turn of the FFT job arbiter, as in its proof
module gb_fft_arb_order_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_fll_req,
    input logic weak_req,
    input logic [NCH-1:0] seq_abort,
    input logic weak_release,
    input logic fft_bad,
    input logic arb_fll_grant,
    input logic [0:0] arb_grant_chan,
    input logic arb_weak_grant,
    input logic arb_own_fll,
    input logic arb_own_weak
);

  // a weak bit refused during an FLL job, not yet granted
  logic weak_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) weak_refused <= 1'b0;
    else if (arb_weak_grant || fft_bad || arb_fll_grant) weak_refused <= 1'b0;
    else if (weak_req && arb_own_fll) weak_refused <= 1'b1;
  end

  // live requests of the last cycle
  logic [NCH-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= seq_fll_req & ~seq_abort;
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(arb_own_fll && arb_own_weak) && !(arb_fll_grant && arb_weak_grant))
  else $error("FLL and weak-search jobs own the engine together");

  a_fll_grant_on_free_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_fll_grant |-> arb_own_fll && !$past(arb_own_weak) && !$past(arb_weak_grant) && !$past(arb_own_fll))
  else $error("FLL job granted while the engine was held");

  a_fll_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_fll_grant |-> live_q[arb_grant_chan])
  else $error("FLL job granted to a channel that did not ask");

  a_weak_grant_not_during_fll :
  assert property (@(posedge clk) disable iff (!rst_n) arb_weak_grant |-> !arb_own_fll)
  else $error("weak bit granted during an FLL job");

  a_weak_keeps_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_own_weak && !weak_release && !fft_bad |=> arb_own_weak)
  else $error("weak job lost the memory before its release");

  // DR-44: an FLL request live through a weak release goes first
  a_fll_after_weak_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_own_weak && weak_release && !arb_weak_grant && |(seq_fll_req & ~seq_abort) && !fft_bad ##1
      |(seq_fll_req & ~seq_abort) && !fft_bad |=> arb_fll_grant)
  else $error("FLL request held off by a weak request after the weak release");

  // DR-1: after a refusal in an FLL job the weak search gets the next turn
  a_weak_turn_after_fll :
  assert property (@(posedge clk) disable iff (!rst_n)
      weak_refused && weak_req && !arb_own_fll && !fft_bad |-> arb_weak_grant)
  else $error("weak bit refused again after the FLL job");

endmodule

bind gb_fft_arb gb_fft_arb_order_chk #(
    .NCH(NCH)
) u_fft_arb_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fll_req(seq_fll_req),
    .weak_req(weak_req),
    .seq_abort(seq_abort),
    .weak_release(weak_release),
    .fft_bad(fft_bad),
    .arb_fll_grant(arb_fll_grant),
    .arb_grant_chan(arb_grant_chan),
    .arb_weak_grant(arb_weak_grant),
    .arb_own_fll(arb_own_fll),
    .arb_own_weak(arb_own_weak)
);
