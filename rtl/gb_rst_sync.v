// Reset synchronizer: asserts at once, releases on the second clock edge
module gb_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg rst_meta_s1;
  reg rst_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_s1 <= 1'b0;
      rst_q_s2    <= 1'b0;
    end else begin
      rst_meta_s1 <= 1'b1;
      rst_q_s2    <= rst_meta_s1;
    end
  end

  assign rst_n_sync = rst_q_s2;

endmodule
