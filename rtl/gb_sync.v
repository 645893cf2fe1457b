// Two-flop synchronizer for asynchronous inputs
module gb_sync #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_d,
    output wire [WIDTH-1:0] sync_q
);

  reg [WIDTH-1:0] sync_meta_s1;
  reg [WIDTH-1:0] sync_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_s1 <= {WIDTH{1'b0}};
      sync_q_s2    <= {WIDTH{1'b0}};
    end else begin
      sync_meta_s1 <= sync_d;
      sync_q_s2    <= sync_meta_s1;
    end
  end

  assign sync_q = sync_q_s2;

endmodule
