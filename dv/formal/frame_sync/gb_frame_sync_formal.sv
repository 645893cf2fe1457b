// Slot ownership between the frame sync, the telecommand decoder and the DMA,
// and the count of every frame end and piece, at the frame sync's ports
module gb_frame_sync_formal (
    input logic clk,
    input logic rst_n,
    input logic [1:0] reg_commit_apply,
    input logic [1:0] seq_abort,
    input logic [1:0] seq_track,
    input logic [1:0] reg_deliver_failed,
    input logic vit_bit_valid,
    input logic [0:0] vit_bit_chan,
    input logic vit_bit,
    input logic take,
    input logic [1:0] give_back,
    input logic fb_read,
    input logic [7:0] fb_word,
    input logic [1:0] tc_mode,
    input logic [1:0] tc_take_req,
    input logic [1:0] tc_offer_req,
    input logic tc_wait_req,
    input logic tc_write_req,
    input logic [0:0] tc_write_chan,
    input logic tc_write_next,
    input logic [7:0] tc_write_word
);

  localparam NCH = 2;

  logic started = 1'b0;
  logic fsy_bit_ready;
  logic fsy_frame_valid;
  logic [0:0] fsy_frame_chan;
  logic fsy_frame_slot;
  logic [10:0] fsy_frame_bytes;
  logic [31:0] fsy_frame_status;
  logic dma_frame_ready;
  logic dma_frame_done;
  logic [0:0] dma_frame_done_chan;
  logic dma_frame_done_slot;
  logic dma_fb_req;
  logic [9:0] dma_fb_addr;
  logic fsy_fb_ack;
  logic fsy_fb_rvalid;
  logic [31:0] fsy_fb_rdata;
  logic [NCH-1:0] fsy_lock;
  logic [NCH-1:0] fsy_polarity;
  logic [NCH-1:0] fsy_evt_frame_ok;
  logic [NCH-1:0] fsy_evt_crc_fail;
  logic [NCH-1:0] fsy_evt_hdr_fail;
  logic [NCH-1:0] fsy_evt_drop_slot;
  logic [NCH-1:0] fsy_evt_drop_lock;
  logic [NCH-1:0] fsy_evt_drop_fail;
  logic [NCH-1:0] fsy_abort_ack;
  logic fsy_illegal;
  logic [NCH-1:0] fsy_fault;
  logic [NCH-1:0] fsy_slot_free;
  logic [NCH-1:0] fsy_slot_next;
  logic [15:0] fsy_frame_crc;
  logic fsy_frame_tc;
  logic dma_frame_wait;

  // Decoder side: a channel in telecommand mode gets no frame sync bits, the
  // decoder holds at most one open slot, takes only a free one, and offers
  // the open one, in the cycle of a take as well. It writes its open slot,
  // or the next slot while no unit holds it, which leaves out the cycle in
  // which the DMA returns it. The mode is fixed from the reset on.
  logic [NCH-1:0] tc_open;
  logic [NCH-1:0] tc_open_slot;
  logic [NCH-1:0] tc_slot_take;
  logic [NCH-1:0] tc_piece_valid;

  wire tc_write_slot = tc_write_next ? fsy_slot_next[tc_write_chan] : tc_open_slot[tc_write_chan];
  wire tc_fb_req = tc_write_req && tc_mode[tc_write_chan] &&
      (tc_write_next ? !u_fsy.u_slots.slot_held[tc_write_chan][tc_write_slot] :
                       tc_open[tc_write_chan]);

  assign tc_piece_valid = tc_mode & tc_offer_req & tc_open;
  assign tc_slot_take = tc_mode & tc_take_req & fsy_slot_free & (~tc_open | tc_piece_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_open <= 2'b00;
      tc_open_slot <= 2'b00;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        if (tc_slot_take[c]) begin
          tc_open[c] <= 1'b1;
          tc_open_slot[c] <= fsy_slot_next[c];
        end else if (tc_piece_valid[c]) begin
          tc_open[c] <= 1'b0;
        end
      end
    end
  end

  logic [NCH-1:0] tc_mode_q;

  always @(posedge clk) tc_mode_q <= tc_mode;

  always @(*) begin
    if (started) assume (tc_mode == tc_mode_q);
    if (vit_bit_valid) assume (!tc_mode[vit_bit_chan]);
  end

  // The shortest frame, 8 bytes, with default tolerances and no header check.
  gb_frame_sync #(
      .NCH(NCH)
  ) u_fsy (
      .clk(clk),
      .rst_n(rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_frame_len({2{11'd8}}),
      .reg_search_tol({2{3'd2}}),
      .reg_check_tol({2{3'd4}}),
      .reg_flywheel({2{4'd3}}),
      .reg_aos_tfvn(4'd0),
      .reg_aos_scid(16'd0),
      .reg_aos_check_en(2'b00),
      .reg_deliver_failed(reg_deliver_failed),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit_chan(vit_bit_chan),
      .vit_bit(vit_bit),
      .fsy_bit_ready(fsy_bit_ready),
      .fsy_slot_free(fsy_slot_free),
      .fsy_slot_next(fsy_slot_next),
      .tc_slot_take(tc_slot_take),
      .tc_fb_req(tc_fb_req),
      .tc_fb_addr({tc_write_chan, tc_write_slot, tc_write_word}),
      .tc_fb_wdata(32'd0),
      .fsy_tc_fb_ack(),
      .tc_piece_valid(tc_piece_valid),
      .tc_piece_slot(tc_open_slot),
      .tc_piece_bytes(22'd0),
      .tc_piece_status(64'd0),
      .tc_piece_crc(32'd0),
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(fsy_frame_crc),
      .fsy_frame_tc(fsy_frame_tc),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(dma_frame_wait),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .fsy_lock(fsy_lock),
      .fsy_polarity(fsy_polarity),
      .fsy_evt_frame_ok(fsy_evt_frame_ok),
      .fsy_evt_crc_fail(fsy_evt_crc_fail),
      .fsy_evt_hdr_fail(fsy_evt_hdr_fail),
      .fsy_evt_drop_slot(fsy_evt_drop_slot),
      .fsy_evt_drop_lock(fsy_evt_drop_lock),
      .fsy_evt_drop_fail(fsy_evt_drop_fail),
      .fsy_abort_ack(fsy_abort_ack),
      .fsy_illegal(fsy_illegal),
      .fsy_fault(fsy_fault)
  );

  // DMA side: takes an offered frame when free, reads only slots it holds
  // and gives a slot back once, or hands a piece back in the cycle after
  // its take
  logic [3:0] owned;
  logic dma_busy;
  logic [1:0] dma_slot;
  logic wait_q;
  wire [1:0] offer_index = {fsy_frame_chan, fsy_frame_slot};

  assign dma_frame_ready = take && fsy_frame_valid && !dma_busy;
  assign dma_frame_wait = wait_q && tc_wait_req;
  assign dma_frame_done = dma_busy && give_back[0] && !wait_q;
  assign dma_frame_done_chan = dma_slot[1];
  assign dma_frame_done_slot = dma_slot[0];
  assign dma_fb_req = dma_busy && fb_read;
  assign dma_fb_addr = {dma_slot, fb_word};

  always @(posedge clk) started <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= 4'd0;
      dma_busy <= 1'b0;
      dma_slot <= 2'd0;
      wait_q <= 1'b0;
    end else begin
      wait_q <= dma_frame_ready && fsy_frame_tc;
      if (dma_frame_done || dma_frame_wait) begin
        owned[dma_slot] <= 1'b0;
        dma_busy <= 1'b0;
      end
      if (dma_frame_ready) begin
        owned[offer_index] <= 1'b1;
        dma_busy <= 1'b1;
        dma_slot <= offer_index;
      end
    end
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // frames ended, frames and pieces kept, and records taken per channel
  logic [7:0] kept[NCH];
  logic [7:0] taken[NCH];
  logic [NCH-1:0] next_take;
  logic [NCH-1:0] piece_q;

  genvar chan;
  generate
    for (chan = 0; chan < NCH; chan = chan + 1) begin : g_chan
      wire ends = fsy_evt_frame_ok[chan] || fsy_evt_crc_fail[chan] || fsy_evt_hdr_fail[chan];
      wire lost = fsy_evt_drop_slot[chan] || fsy_evt_drop_fail[chan];
      wire [7:0] kept_now = kept[chan] + {7'd0, ends && !lost} + {7'd0, piece_q[chan]};
      wire [7:0] pending = kept_now - taken[chan];
      wire handed_back = dma_frame_wait && dma_slot[1] == chan;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kept[chan] <= 8'd0;
          taken[chan] <= 8'd0;
          next_take[chan] <= 1'b0;
          piece_q[chan] <= 1'b0;
        end else begin
          kept[chan] <= kept_now;
          piece_q[chan] <= tc_piece_valid[chan];
          taken[chan] <= taken[chan] + {7'd0, dma_frame_ready && fsy_frame_chan == chan} -
              {7'd0, handed_back};
          if (dma_frame_ready && fsy_frame_chan == chan) next_take[chan] <= ~next_take[chan];
          if (handed_back) next_take[chan] <= dma_slot[0];
        end
      end

      always @(*) begin
        if (rst_n && started) begin
          // one event per frame end, and a loss only at a frame end
          assert (fsy_evt_frame_ok[chan] + fsy_evt_crc_fail[chan] + fsy_evt_hdr_fail[chan] <= 2'd1);
          if (lost) assert (ends);
          assert (!(fsy_evt_drop_slot[chan] && fsy_evt_drop_fail[chan]));
          // every frame and piece kept is offered, and nothing else, and a
          // frame channel offers frames, a telecommand channel pieces
          assert (pending + {7'd0, tc_open[chan]} <= 8'd2);
          if (dma_frame_ready && fsy_frame_chan == chan) assert (pending != 8'd0);
          if (fsy_frame_valid && fsy_frame_chan == chan) assert (fsy_frame_tc == tc_mode[chan]);
          // a channel's frames and pieces go out in the order they were
          // kept, which fills the two slots in turn, also after a hand-back
          if (dma_frame_ready && fsy_frame_chan == chan) assert (fsy_frame_slot == next_take[chan]);
          // helpers: the slots ready for the DMA are the records kept and not
          // taken, from the next one to go out, then comes the decoder's open
          // slot, and the next slot to fill is the one after them
          assert (u_fsy.u_slots.offer_ptr[chan] == next_take[chan]);
          if (pending == 8'd1) assert (u_fsy.u_slots.slot_ready[chan][next_take[chan]]);
          assert (u_fsy.u_slots.fill_ptr[chan] == (next_take[chan] ^ pending[0] ^ tc_open[chan]));
          if (u_fsy.ctx_has_slot[chan]) assert (u_fsy.ctx_slot[chan] == u_fsy.u_slots.fill_ptr[chan]);
          assert (pending == {7'd0, u_fsy.u_slots.slot_ready[chan][0]} + {7'd0, u_fsy.u_slots.slot_ready[chan][1]});
          if (tc_open[chan]) assert (tc_mode[chan] && tc_open_slot[chan] == (next_take[chan] ^ pending[0]));
          if (tc_open[chan]) assert (u_fsy.u_slots.slot_held[chan][tc_open_slot[chan]] && !u_fsy.u_slots.slot_ready[chan][tc_open_slot[chan]] && !owned[{chan[0], tc_open_slot[chan]}]);
          if (tc_mode[chan]) assert (!u_fsy.ctx_has_slot[chan] && !(u_fsy.in_valid_s1 && u_fsy.in_chan_s1 == chan));
          for (int slot = 0; slot < 2; slot++) begin
            if (u_fsy.u_slots.slot_ready[chan][slot]) assert (u_fsy.u_slots.slot_tc[2*chan+slot] == tc_mode[chan]);
            if (owned[{chan[0], slot[0]}]) assert (u_fsy.u_slots.slot_tc[2*chan+slot] == tc_mode[chan]);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && started) begin
      // the frame sync offers and writes only slots that the DMA does not hold
      if (fsy_frame_valid) assert (!owned[offer_index]);
      if (u_fsy.u_frame_buffer.ram_we) assert (!owned[u_fsy.u_frame_buffer.ram_addr[9:8]]);
      assert (!fsy_illegal);
    end
  end

  // Helper invariants on the slot state of the frame sync, which close the
  // induction. They name its internal registers.
  genvar help_chan;

  generate
    for (help_chan = 0; help_chan < NCH; help_chan = help_chan + 1) begin : g_help
      always @(*) begin
        if (rst_n && started) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (owned[{help_chan[0], slot[0]}]) assert (u_fsy.u_slots.slot_held[help_chan][slot] && !u_fsy.u_slots.slot_ready[help_chan][slot]);
            if (u_fsy.u_slots.slot_ready[help_chan][slot]) assert (u_fsy.u_slots.slot_held[help_chan][slot]);
          end
          if (u_fsy.ctx_has_slot[help_chan]) assert (!owned[{help_chan[0], u_fsy.ctx_slot[help_chan]}] && u_fsy.u_slots.slot_held[help_chan][u_fsy.ctx_slot[help_chan]] && !u_fsy.u_slots.slot_ready[help_chan][u_fsy.ctx_slot[help_chan]]);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && started) begin
      if (u_fsy.u_slots.offer_valid) assert (u_fsy.u_slots.slot_ready[u_fsy.u_slots.offer_chan][u_fsy.u_slots.offer_slot]);
      if (u_fsy.u_slots.offer_valid) assert (u_fsy.u_slots.offer_slot == u_fsy.u_slots.offer_ptr[u_fsy.u_slots.offer_chan]);
      if (wait_q) assert (dma_busy && !u_fsy.u_slots.offer_valid && u_fsy.u_slots.offer_chan == dma_slot[1] && u_fsy.u_slots.offer_slot == dma_slot[0] && u_fsy.u_slots.offer_ptr[dma_slot[1]] != dma_slot[0]);
      if (u_fsy.wr_valid) assert (!owned[u_fsy.wr_addr[9:8]]);
      assert (dma_busy == (owned != 4'd0));
      if (dma_busy) assert (owned[dma_slot]);
      assert (owned == 4'd0 || owned == 4'd1 || owned == 4'd2 || owned == 4'd4 || owned == 4'd8);
    end
  end

endmodule
