// APB4 protocol checker, bound to a top of either build
module gb_apb_chk #(
    parameter int unsigned WAIT_LIMIT = 256
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);
  int unsigned errors = 0;

  // requester side
  a_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else begin
    errors++;
    $error("apb: setup phase not followed by access");
  end
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else begin
    errors++;
    $error("apb: payload changed between setup and access");
  end
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else begin
    errors++;
    $error("apb: transfer changed during wait states");
  end
  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else begin
    errors++;
    $error("apb: PSTRB set on a read");
  end

  // completer side
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !(psel && penable && pready))
  else begin
    errors++;
    $error("apb: transfer completed during reset");
  end
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else begin
    errors++;
    $error("apb: unknown PREADY");
  end
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(pslverr))
  else begin
    errors++;
    $error("apb: unknown PSLVERR");
  end
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(prdata))
  else begin
    errors++;
    $error("apb: unknown PRDATA on a read");
  end
  a_slverr_end :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else begin
    errors++;
    $error("apb: PSLVERR outside the last cycle of a transfer");
  end

  // bounded wait states
  int unsigned waited;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= 0;
    else if (psel && penable && !pready) waited <= waited + 1;
    else waited <= 0;
  end
  a_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n) waited < WAIT_LIMIT)
  else begin
    errors++;
    $error("apb: more than %0d wait states", WAIT_LIMIT);
  end
endmodule
