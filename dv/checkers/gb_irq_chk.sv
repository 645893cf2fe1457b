// Interrupt status invariants
module gb_irq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] core_irq_evt,
    input logic [23:0] reg_irq_enable,
    input logic [23:0] reg_irq_clear,
    input logic [23:0] irq_status,
    input logic        irq
);

  a_irq_level :
  assert property (@(posedge clk) irq == |(irq_status & reg_irq_enable));

  a_clear_in_reset :
  assert property (@(posedge clk) !rst_n |-> irq_status == 24'h0);

  genvar source;
  generate
    for (source = 0; source < 24; source++) begin : g_source
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_n) core_irq_evt[source] |=> irq_status[source]);

      a_set_needs_event :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && $rose(
          irq_status[source]
      ) |-> $past(
          core_irq_evt[source]
      ));

      a_clear_needs_write :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && $fell(
          irq_status[source]
      ) |-> $past(
          reg_irq_clear[source]
      ));
    end
  endgenerate

endmodule

bind gb_irq gb_irq_chk u_gb_irq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .core_irq_evt(core_irq_evt),
    .reg_irq_enable(reg_irq_enable),
    .reg_irq_clear(reg_irq_clear),
    .irq_status(irq_status),
    .irq(irq)
);
