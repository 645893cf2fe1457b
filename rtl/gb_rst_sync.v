module gb_rst_sync (
    input wire clk,
    input wire rst_n,
    output wire rst_n_sync
);
endmodule
