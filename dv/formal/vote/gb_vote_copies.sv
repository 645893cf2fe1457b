// Voted registers held inside a unit: each copy not upset at the last clock
// edge equals the vote, so the vote, which is all the unit reads, is the
// value every copy was written with.
module gb_vote_copies #(
    parameter W = 8
) (
    input logic clk,
    input logic started,
    input logic [2:0] upset_q,
    input logic [W-1:0] copy_a,
    input logic [W-1:0] copy_b,
    input logic [W-1:0] copy_c
);

  wire [W-1:0] vote = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);

  always @(*) begin
    if (started) begin
      if (!upset_q[0]) assert (copy_a == vote);
      if (!upset_q[1]) assert (copy_b == vote);
      if (!upset_q[2]) assert (copy_c == vote);
    end
  end

endmodule
