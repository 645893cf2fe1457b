// Register held in three copies with a bitwise majority vote. Every copy
// loads the one next value that arrives on the port, so the logic that forms
// it lies outside this module and exists once. Synthesis keeps the border of
// this module and is told not to join the copies.
module gb_vote_reg #(
    parameter W = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] next,
    output wire [W-1:0] q
);

  reg [W-1:0] copy0;
  reg [W-1:0] copy1;
  reg [W-1:0] copy2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy0 <= {W{1'b0}};
      copy1 <= {W{1'b0}};
      copy2 <= {W{1'b0}};
    end else begin
      copy0 <= next;
      copy1 <= next;
      copy2 <= next;
    end
  end

  assign q = (copy0 & copy1) | (copy0 & copy2) | (copy1 & copy2);

endmodule
