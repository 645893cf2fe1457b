// Three copies of a DMA register with a majority vote written back every cycle.
// The copies share one next value, so synthesis must be told to keep them.
module gb_dma_tmr #(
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
