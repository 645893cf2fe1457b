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
    input logic reg_dma_stop
);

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
    .reg_dma_stop(reg_dma_stop)
);
