// Two voted registers with the same input, one of which takes upsets in its copies
module gb_vote_reg_vote #(
    parameter W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [W-1:0] next,
    input logic upset_a,
    input logic upset_b,
    input logic upset_c
);

  logic [W-1:0] q_gold;
  logic [W-1:0] q_upset;

  gb_vote_reg #(
      .W(W)
  ) u_gold (
      .clk  (clk),
      .rst_n(rst_n),
      .next (next),
      .q    (q_gold)
  );

  gb_vote_reg #(
      .W(W)
  ) u_upset (
      .clk  (clk),
      .rst_n(rst_n),
      .next (next),
      .q    (q_upset)
  );

  // reset first, then at most one copy upset in any cycle
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    assume ({2'd0, upset_a} + {2'd0, upset_b} + {2'd0, upset_c} <= 3'd1);
  end

  always @(*) begin
    if (started) assert (q_upset == q_gold);
  end

endmodule
