// Record word FIFO and frame buffer reads of the DMA
module gb_dma_fetch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] wfifo_count,
    input logic       wfifo_push,
    input logic       wfifo_pop,
    input logic [1:0] fetch_in_flight,
    input logic       frame_done,
    input logic       fsy_fb_rvalid,
    input logic       st_drain
);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_count <= 4'd8)
  else $error("record word FIFO holds more than eight words");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_push && wfifo_count == 4'd8 |-> wfifo_pop)
  else $error("record word pushed into a full FIFO");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_pop |-> wfifo_count != 4'd0)
  else $error("record word popped from an empty FIFO");

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_in_flight <= 2'd2)
  else $error("more than two frame buffer reads in flight");

  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_fb_rvalid |-> fetch_in_flight != 2'd0)
  else $error("frame buffer word with no read in flight");

  a_slot_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> !frame_done)
  else $error("slot returned twice in a row");

  a_drain_fills :
  assert property (@(posedge clk) disable iff (!rst_n) st_drain |-> !wfifo_push)
  else $error("record word pushed while draining");

endmodule

bind gb_dma_fetch gb_dma_fetch_chk u_dma_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wfifo_count(wfifo_count),
    .wfifo_push(wfifo_push),
    .wfifo_pop(wfifo_pop),
    .fetch_in_flight(fetch_in_flight),
    .frame_done(frame_done),
    .fsy_fb_rvalid(fsy_fb_rvalid),
    .st_drain(st_drain)
);
