// Unknown-value check of the control outputs in gate-level runs
module gls_xcheck (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic wvalid,
    input logic bready,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [11:0] dac_i,
    input logic [11:0] dac_q
);

  bit reset_seen = 1'b0;
  bit released = 1'b0;
  longint unsigned checked = 0;
  int unsigned unknown = 0;
  bit dac_reported = 1'b0;
  longint unsigned progress = 100000;

  initial void'($value$plusargs("progress=%d", progress));

  always @(negedge rst_n) reset_seen <= 1'b1;

  // The outputs are sampled on the falling edge, half a period after the
  // registers behind them have settled.
  always @(negedge clk) begin
    if (reset_seen && rst_n === 1'b1) begin
      if (!released) begin
        released <= 1'b1;
        $display("xcheck: reset released at %0t", $time);
      end
      checked++;
      if (checked % progress == 0) $display("xcheck: %0d cycles after reset at %0t", checked, $time);
      if ($isunknown({awvalid, wvalid, bready, pready, pslverr, irq})) begin
        unknown++;
        if (unknown <= 10) begin
          $error("xcheck: unknown control output at %0t: awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
                 $time, awvalid, wvalid, bready, pready, pslverr, irq);
        end
      end
      if (!dac_reported && $isunknown({dac_i, dac_q})) begin
        dac_reported = 1'b1;
        $display("xcheck: DAC outputs unknown at %0t (data, not judged)", $time);
      end
    end
  end

  final begin
    if (!reset_seen || checked == 0) begin
      $error("xcheck: the reset was never seen to fall and rise");
    end else if (unknown != 0) begin
      $error("xcheck: %0d of %0d cycles after reset had an unknown control output", unknown, checked);
    end else begin
      $display("xcheck passed: control outputs known in all %0d cycles after reset", checked);
    end
  end

endmodule
