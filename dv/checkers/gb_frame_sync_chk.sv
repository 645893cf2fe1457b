// Frame sync handshake, frame buffer port and shared slot checks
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
    input logic [15:0] fsy_frame_crc,
    input logic fsy_frame_tc,
    input logic dma_frame_ready,
    input logic dma_frame_wait,
    input logic dma_fb_req,
    input logic fsy_fb_ack,
    input logic fsy_fb_rvalid,
    input logic wr_valid,
    input logic tc_fb_req,
    input logic [9:0] tc_fb_addr,
    input logic fsy_tc_fb_ack,
    input logic [NCH-1:0] tc_slot_take,
    input logic [NCH-1:0] tc_piece_valid,
    input logic [NCH-1:0] tc_piece_slot,
    input logic [NCH-1:0] fsy_slot_free,
    input logic [NCH-1:0] slot_claim,
    input logic [NCH-1:0] slot_keep,
    input logic [1:0] slot_held[NCH],
    input logic [1:0] slot_ready[NCH],
    input logic offer_valid,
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
  ) && $stable(
      fsy_frame_crc
  ) && $stable(
      fsy_frame_tc
  ))
  else $error("frame offer changed before it was taken");

  a_offer_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsy_frame_valid && !fsy_frame_tc |-> fsy_frame_bytes >= 11'd8 && fsy_frame_bytes <= 11'd1024)
  else $error("offered frame length out of range");

  a_piece_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsy_frame_valid && fsy_frame_tc |-> fsy_frame_bytes >= 11'd7 && fsy_frame_bytes <= 11'd1022)
  else $error("offered telecommand piece length out of range");

  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && fsy_fb_ack))
  else $error("read accepted in a write cycle");

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_fb_ack |-> dma_fb_req)
  else $error("read acknowledged without a request");

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_fb_ack |=> fsy_fb_rvalid)
  else $error("read data not returned one cycle after the acknowledge");

  // decoder writes between frame sync's writes and the DMA's reads
  a_tc_write_after_fsy :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && fsy_tc_fb_ack))
  else $error("decoder write accepted in a frame sync write cycle");

  a_tc_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_tc_fb_ack |-> tc_fb_req)
  else $error("decoder write acknowledged without a request");

  a_tc_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) tc_fb_req && !wr_valid |-> fsy_tc_fb_ack)
  else $error("decoder write held off by a read");

  a_read_after_tc :
  assert property (@(posedge clk) disable iff (!rst_n) !(tc_fb_req && fsy_fb_ack))
  else $error("read accepted in a decoder write cycle");

  // A piece handed back is the offer taken in the cycle before, and no
  // other offer is loaded in that cycle.
  a_wait_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) dma_frame_wait |-> $past(
      fsy_frame_valid && dma_frame_ready && fsy_frame_tc
  ))
  else $error("piece handed back that was not taken in the cycle before");

  a_wait_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) dma_frame_wait |=> !offer_valid)
  else $error("offer loaded in the cycle a piece was handed back");

  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_chan
      // shared slots: one unit fills a channel, and the decoder takes only
      // a free slot, offers only a slot it holds and has not offered, and
      // never writes an offered slot
      a_one_filler :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_slot_take[c] |-> !slot_claim[c] && !slot_keep[c])
      else $error("frame sync and the decoder fill channel %0d in one cycle", c);

      a_take_free :
      assert property (@(posedge clk) disable iff (!rst_n) tc_slot_take[c] |-> fsy_slot_free[c])
      else $error("decoder took a held slot of channel %0d", c);

      a_piece_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_piece_valid[c] |-> slot_held[c][tc_piece_slot[c]] && !slot_ready[c][tc_piece_slot[c]])
      else $error("piece offered from a slot of channel %0d not held or already offered", c);

      a_tc_write_not_offered :
      assert property (@(posedge clk) disable iff (!rst_n)
          fsy_tc_fb_ack && (NCH == 1 || tc_fb_addr[9] == c[0]) |-> !slot_ready[c][tc_fb_addr[8]])
      else $error("decoder write to an offered slot of channel %0d", c);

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
    .fsy_frame_crc(fsy_frame_crc),
    .fsy_frame_tc(fsy_frame_tc),
    .dma_frame_ready(dma_frame_ready),
    .dma_frame_wait(dma_frame_wait),
    .dma_fb_req(dma_fb_req),
    .fsy_fb_ack(fsy_fb_ack),
    .fsy_fb_rvalid(fsy_fb_rvalid),
    .wr_valid(wr_valid),
    .tc_fb_req(tc_fb_req),
    .tc_fb_addr(tc_fb_addr),
    .fsy_tc_fb_ack(fsy_tc_fb_ack),
    .tc_slot_take(tc_slot_take),
    .tc_piece_valid(tc_piece_valid),
    .tc_piece_slot(tc_piece_slot),
    .fsy_slot_free(fsy_slot_free),
    .slot_claim(slot_claim),
    .slot_keep(slot_keep),
    .slot_held(u_slots.slot_held),
    .slot_ready(u_slots.slot_ready),
    .offer_valid(u_slots.offer_valid),
    .fsy_abort_ack(fsy_abort_ack),
    .fsy_evt_frame_ok(fsy_evt_frame_ok),
    .fsy_evt_crc_fail(fsy_evt_crc_fail),
    .fsy_evt_hdr_fail(fsy_evt_hdr_fail),
    .fsy_illegal(fsy_illegal),
    .fsy_fault(fsy_fault),
    .fsy_lock(fsy_lock)
);
