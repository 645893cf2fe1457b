// AXI write master and record handshake checks
module gb_dma_chk (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [31:0] awaddr,
    input logic [7:0] awlen,
    input logic wvalid,
    input logic wready,
    input logic [31:0] wdata,
    input logic wlast,
    input logic bvalid,
    input logic [2:0] outstanding,
    input logic dma_idle,
    input logic reg_dma_stop,
    input logic [3:0] wstrb,
    input logic [6:0] owed,
    input logic fill_mode,
    input logic [3:0] rec_state,
    input logic dma_illegal
);

  localparam logic [3:0] ST_DRAIN = 4'b1000;

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("AW changed before it was accepted");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ))
  else $error("W changed before it was accepted");

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < 8'd16)
  else $error("burst longer than 16 beats");

  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> ({1'b0, awaddr[11:2]} + {3'd0, awlen}) < 11'd1024)
  else $error("burst crosses a 4 KB boundary");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 3'd4)
  else $error("more than four bursts outstanding");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> outstanding != 3'd0)
  else $error("B response with no burst outstanding");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> !awvalid && !wvalid)
  else $error("AXI valid while idle");

  a_stop_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle && reg_dma_stop |=> dma_idle)
  else $error("idle dropped while stopped");

  // upset recovery
  a_owed_covers_w :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> owed != 7'd0)
  else $error("W beat with no beat owed");

  a_zero_strobe_only_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wstrb != 4'hF |-> fill_mode && wstrb == 4'h0)
  else $error("W beat with strobes other than all or none, or outside a drain");

  a_no_burst_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) rec_state == ST_DRAIN |=> !$rose(awvalid))
  else $error("burst issued while draining");

  a_illegal_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_illegal |=> !dma_illegal)
  else $error("illegal-state pulse longer than a cycle");

endmodule

bind gb_dma gb_dma_chk u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .awaddr(awaddr),
    .awlen(awlen),
    .wvalid(wvalid),
    .wready(wready),
    .wdata(wdata),
    .wlast(wlast),
    .bvalid(bvalid),
    .outstanding(outstanding),
    .dma_idle(dma_idle),
    .reg_dma_stop(reg_dma_stop),
    .wstrb(wstrb),
    .owed(owed),
    .fill_mode(fill_mode),
    .rec_state(rec_state),
    .dma_illegal(dma_illegal)
);
