module gb_sync #(
    parameter WIDTH = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [WIDTH-1:0] sync_d,
    output wire [WIDTH-1:0] sync_q
);
endmodule
