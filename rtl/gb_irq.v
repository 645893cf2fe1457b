// Interrupt status. A bit is set by its event and cleared by a write of one
// from the register block. An event in the same cycle as its clear keeps the
// bit set so that no event is lost.
module gb_irq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [23:0] core_irq_evt,
    input  wire [23:0] reg_irq_enable,
    input  wire [23:0] reg_irq_clear,
    output wire [23:0] irq_status,
    output wire        irq
);

  // shared register map, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  reg [IRQ_W-1:0] irq_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= core_irq_evt | (irq_status_q & ~reg_irq_clear);
    end
  end

  assign irq_status = irq_status_q;
  assign irq = |(irq_status_q & reg_irq_enable);

endmodule
