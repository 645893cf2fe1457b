// Frame sync handshake and frame buffer port checks
module gb_frame_sync_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_abort,
    input logic fsy_frame_valid,
    input logic [0:0] fsy_frame_chan,
    input logic fsy_frame_slot,
    input logic [10:0] fsy_frame_bytes,
    input logic [31:0] fsy_frame_status,
    input logic dma_frame_ready,
    input logic dma_fb_req,
    input logic fsy_fb_ack,
    input logic fsy_fb_rvalid,
    input logic wr_valid,
    input logic [NCH-1:0] fsy_abort_ack,
    input logic [NCH-1:0] fsy_evt_frame_ok,
    input logic [NCH-1:0] fsy_evt_crc_fail,
    input logic [NCH-1:0] fsy_evt_hdr_fail,
    input logic fsy_illegal,
    input logic [NCH-1:0] fsy_fault,
    input logic [NCH-1:0] fsy_lock
);

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsy_frame_valid && !dma_frame_ready |=> fsy_frame_valid && $stable(
      fsy_frame_chan
  ) && $stable(
      fsy_frame_slot
  ) && $stable(
      fsy_frame_bytes
  ) && $stable(
      fsy_frame_status
  ))
  else $error("frame offer changed before it was taken");

  a_offer_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsy_frame_valid |-> fsy_frame_bytes >= 11'd8 && fsy_frame_bytes <= 11'd1024)
  else $error("offered frame length out of range");

  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && fsy_fb_ack))
  else $error("read accepted in a write cycle");

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_fb_ack |-> dma_fb_req)
  else $error("read acknowledged without a request");

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_fb_ack |=> fsy_fb_rvalid)
  else $error("read data not returned one cycle after the acknowledge");

  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_chan
      a_one_check_result :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {fsy_evt_frame_ok[c], fsy_evt_crc_fail[c], fsy_evt_hdr_fail[c]}
      ))
      else $error("more than one check result for one frame");

      a_ack_released :
      assert property (@(posedge clk) disable iff (!rst_n) !seq_abort[c] |=> !fsy_abort_ack[c])
      else $error("abort acknowledge held after the request fell");
    end
  endgenerate


  // upset checks: a fault only with the illegal pulse
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (fsy_fault != '0) |-> fsy_illegal)
  else $error("fsy fault without an illegal state");

  for (genvar c = 0; c < NCH; c++) begin : g_upset
    a_fault_unlocks :
    assert property (@(posedge clk) disable iff (!rst_n) fsy_fault[c] |=> !fsy_lock[c])
    else $error("frame sync still locked after an illegal context, channel %0d", c);
  end

endmodule

bind gb_frame_sync gb_frame_sync_chk #(
    .NCH(NCH)
) u_frame_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_abort(seq_abort),
    .fsy_frame_valid(fsy_frame_valid),
    .fsy_frame_chan(fsy_frame_chan),
    .fsy_frame_slot(fsy_frame_slot),
    .fsy_frame_bytes(fsy_frame_bytes),
    .fsy_frame_status(fsy_frame_status),
    .dma_frame_ready(dma_frame_ready),
    .dma_fb_req(dma_fb_req),
    .fsy_fb_ack(fsy_fb_ack),
    .fsy_fb_rvalid(fsy_fb_rvalid),
    .wr_valid(wr_valid),
    .fsy_abort_ack(fsy_abort_ack),
    .fsy_evt_frame_ok(fsy_evt_frame_ok),
    .fsy_evt_crc_fail(fsy_evt_crc_fail),
    .fsy_evt_hdr_fail(fsy_evt_hdr_fail),
    .fsy_illegal(fsy_illegal),
    .fsy_fault(fsy_fault),
    .fsy_lock(fsy_lock)
);
