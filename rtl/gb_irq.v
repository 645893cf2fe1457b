module gb_irq (
    input wire clk,
    input wire rst_n,
    input wire [23:0] core_irq_evt,
    input wire [23:0] reg_irq_enable,
    input wire [23:0] reg_irq_clear,
    output wire [23:0] irq_status,
    output wire irq
);
endmodule
