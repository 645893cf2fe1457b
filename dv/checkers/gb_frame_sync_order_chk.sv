// Slot ownership, frame order and frame-end counts of the frame sync, as in its proof
module gb_frame_sync_order_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fsy_frame_valid,
    input logic [0:0] fsy_frame_chan,
    input logic fsy_frame_slot,
    input logic dma_frame_ready,
    input logic dma_frame_wait,
    input logic dma_frame_done,
    input logic [0:0] dma_frame_done_chan,
    input logic dma_frame_done_slot,
    input logic fsy_tc_fb_ack,
    input logic [9:0] tc_fb_addr,
    input logic [NCH-1:0] fsy_evt_frame_ok,
    input logic [NCH-1:0] fsy_evt_crc_fail,
    input logic [NCH-1:0] fsy_evt_hdr_fail,
    input logic [NCH-1:0] fsy_evt_drop_slot,
    input logic [NCH-1:0] fsy_evt_drop_fail
);

  // slots the DMA holds, and the slot each channel hands over next; a piece
  // handed back to wait is the channel's next one again
  logic [3:0] owned;
  logic [1:0] next_take;
  logic [1:0] taken_index;
  wire [1:0] offer_index = {fsy_frame_chan, fsy_frame_slot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
      next_take <= '0;
      taken_index <= '0;
    end else begin
      if (dma_frame_done) owned[{dma_frame_done_chan, dma_frame_done_slot}] <= 1'b0;
      if (dma_frame_wait) begin
        owned[taken_index] <= 1'b0;
        next_take[taken_index[1]] <= taken_index[0];
      end
      if (dma_frame_ready && fsy_frame_valid) begin
        owned[offer_index] <= 1'b1;
        next_take[fsy_frame_chan] <= ~next_take[fsy_frame_chan];
        taken_index <= offer_index;
      end
    end
  end

  a_offer_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_frame_valid |-> !owned[offer_index])
  else $error("frame offered from a slot the DMA holds");

  a_tc_write_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsy_tc_fb_ack |-> !owned[{NCH > 1 ? tc_fb_addr[9] : 1'b0, tc_fb_addr[8]}])
  else $error("decoder write to a slot the DMA holds");

  a_frames_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsy_frame_valid && dma_frame_ready |-> fsy_frame_slot == next_take[fsy_frame_chan])
  else $error("frame handed over out of order");

  genvar chan;
  generate
    for (chan = 0; chan < NCH; chan = chan + 1) begin : g_chan
      a_one_end_event :
      assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0({fsy_evt_frame_ok[chan], fsy_evt_crc_fail[chan], fsy_evt_hdr_fail[chan]}))
      else $error("two frame-end events at once, channel %0d", chan);

      a_drop_at_end :
      assert property (@(posedge clk) disable iff (!rst_n)
          fsy_evt_drop_slot[chan] || fsy_evt_drop_fail[chan] |->
          fsy_evt_frame_ok[chan] || fsy_evt_crc_fail[chan] || fsy_evt_hdr_fail[chan])
      else $error("frame dropped without a frame end, channel %0d", chan);

      a_one_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(fsy_evt_drop_slot[chan] && fsy_evt_drop_fail[chan]))
      else $error("frame dropped twice, channel %0d", chan);
    end
  endgenerate

endmodule

bind gb_frame_sync gb_frame_sync_order_chk #(
    .NCH(NCH)
) u_frame_sync_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fsy_frame_valid(fsy_frame_valid),
    .fsy_frame_chan(fsy_frame_chan),
    .fsy_frame_slot(fsy_frame_slot),
    .dma_frame_ready(dma_frame_ready),
    .dma_frame_wait(dma_frame_wait),
    .dma_frame_done(dma_frame_done),
    .dma_frame_done_chan(dma_frame_done_chan),
    .dma_frame_done_slot(dma_frame_done_slot),
    .fsy_tc_fb_ack(fsy_tc_fb_ack),
    .tc_fb_addr(tc_fb_addr),
    .fsy_evt_frame_ok(fsy_evt_frame_ok),
    .fsy_evt_crc_fail(fsy_evt_crc_fail),
    .fsy_evt_hdr_fail(fsy_evt_hdr_fail),
    .fsy_evt_drop_slot(fsy_evt_drop_slot),
    .fsy_evt_drop_fail(fsy_evt_drop_fail)
);
