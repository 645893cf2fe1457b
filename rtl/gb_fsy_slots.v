// Frame buffer slots of frame sync, shared with the telecommand decoder.
// Each channel hands out its two slots in turn to whichever unit fills that
// channel, and the offers to the DMA follow the same order, so a channel's
// frames and telecommand pieces always leave in slot order. A telecommand
// piece that the DMA hands back for lack of ring room is offered again later.
module gb_fsy_slots #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] fsy_claim,
    input wire [NCH-1:0] fsy_release,
    input wire [NCH-1:0] fsy_keep,
    input wire [NCH-1:0] fsy_slot,
    input wire [10:0] fsy_keep_bytes,
    input wire [31:0] fsy_keep_status,
    input wire [NCH-1:0] tc_slot_take,
    input wire [NCH-1:0] tc_piece_valid,
    input wire [NCH-1:0] tc_piece_slot,
    input wire [NCH*11-1:0] tc_piece_bytes,
    input wire [NCH*32-1:0] tc_piece_status,
    input wire [NCH*16-1:0] tc_piece_crc,
    input wire dma_frame_ready,
    input wire dma_frame_wait,
    input wire dma_frame_done,
    input wire [0:0] dma_frame_done_chan,
    input wire dma_frame_done_slot,
    output wire [NCH-1:0] fsy_slot_free,
    output wire [NCH-1:0] fsy_slot_next,
    output wire fsy_frame_valid,
    output wire [0:0] fsy_frame_chan,
    output wire fsy_frame_slot,
    output wire [10:0] fsy_frame_bytes,
    output wire [31:0] fsy_frame_status,
    output wire [15:0] fsy_frame_crc,
    output wire fsy_frame_tc
);

  localparam LEN_W = 11;
  localparam CRC_W = 16;
  localparam ENTRIES = 2 * NCH;
  localparam SLOT_INDEX_W = (NCH > 1) ? 2 : 1;

  integer chan;
  integer entry;

  // Folds to zero with one channel, so that no one-entry array is indexed
  // past its end.
  function [0:0] ch_entry;
    input [0:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : 1'b0;
    end
  endfunction

  reg [1:0] slot_held[0:NCH-1];
  reg [1:0] slot_ready[0:NCH-1];
  reg [NCH-1:0] fill_ptr;
  reg [NCH-1:0] offer_ptr;
  reg [31:0] slot_status[0:ENTRIES-1];
  reg [LEN_W-1:0] slot_bytes[0:ENTRIES-1];
  reg [CRC_W-1:0] slot_crc[0:ENTRIES-1];
  reg [ENTRIES-1:0] slot_tc;

  reg offer_valid;
  reg [0:0] offer_chan;
  reg offer_slot;
  reg offer_last;
  reg [0:0] offer_pick;
  reg offer_pick_valid;
  reg [NCH-1:0] offer_waiting;
  wire offer_accept = offer_valid && dma_frame_ready;
  // The channel bit is dropped in the small build.
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] offer_index = {offer_chan, offer_slot};
  // verilator lint_on UNUSEDSIGNAL

  // next slot of each channel
  genvar chan_g;
  generate
    for (chan_g = 0; chan_g < NCH; chan_g = chan_g + 1) begin : g_next
      wire done_here = dma_frame_done && dma_frame_done_chan == chan_g[0:0] &&
          dma_frame_done_slot == fill_ptr[chan_g];
      assign fsy_slot_next[chan_g] = fill_ptr[chan_g];
      assign fsy_slot_free[chan_g] = !slot_held[chan_g][fill_ptr[chan_g]] || done_here;
    end
  endgenerate

  // offer choice, alternating between channels
  always @(*) begin
    for (chan = 0; chan < NCH; chan = chan + 1) begin
      offer_waiting[chan] = slot_ready[chan][offer_ptr[chan]];
    end
    offer_pick = 1'b0;
    offer_pick_valid = 1'b0;
    if (NCH > 1 && offer_waiting[NCH-1] && (offer_last == 1'b0 || !offer_waiting[0])) begin
      offer_pick = 1'b1;
      offer_pick_valid = 1'b1;
    end else if (offer_waiting[0]) begin
      offer_pick = 1'b0;
      offer_pick_valid = 1'b1;
    end
  end

  // slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr  <= {NCH{1'b0}};
      offer_ptr <= {NCH{1'b0}};
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        slot_held[chan]  <= 2'b00;
        slot_ready[chan] <= 2'b00;
      end
    end else begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        if (dma_frame_done && dma_frame_done_chan == chan[0:0]) begin
          slot_held[chan][dma_frame_done_slot] <= 1'b0;
        end
        if (fsy_release[chan]) begin
          slot_held[chan][fsy_slot[chan]] <= 1'b0;
        end else if (fsy_claim[chan] || tc_slot_take[chan]) begin
          slot_held[chan][fill_ptr[chan]] <= 1'b1;
        end

        // Frame sync moves on when a frame is kept, the decoder as soon as
        // it takes a slot. Only one of them fills a channel at a time.
        if (fsy_keep[chan] || tc_slot_take[chan]) begin
          fill_ptr[chan] <= ~fill_ptr[chan];
        end
        if (fsy_keep[chan]) begin
          slot_ready[chan][fsy_slot[chan]] <= 1'b1;
        end
        if (tc_piece_valid[chan]) begin
          slot_ready[chan][tc_piece_slot[chan]] <= 1'b1;
        end

        if (offer_accept && offer_chan == chan[0:0]) begin
          slot_ready[chan][offer_slot] <= 1'b0;
          offer_ptr[chan] <= ~offer_ptr[chan];
        end

        // A piece handed back by the DMA is the channel's next offer again.
        if (dma_frame_wait && offer_chan == chan[0:0]) begin
          slot_ready[chan][offer_slot] <= 1'b1;
          offer_ptr[chan] <= offer_slot;
        end
      end
    end
  end

  // offered fields of each slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tc <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        slot_status[entry] <= 32'd0;
        slot_bytes[entry]  <= {LEN_W{1'b0}};
        slot_crc[entry]    <= {CRC_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (fsy_keep[entry/2] && fsy_slot[entry/2] == entry[0]) begin
          slot_status[entry] <= fsy_keep_status;
          slot_bytes[entry]  <= fsy_keep_bytes;
          slot_crc[entry]    <= {CRC_W{1'b0}};
          slot_tc[entry]     <= 1'b0;
        end else if (tc_piece_valid[entry/2] && tc_piece_slot[entry/2] == entry[0]) begin
          slot_status[entry] <= tc_piece_status[(entry/2)*32+:32];
          slot_bytes[entry]  <= tc_piece_bytes[(entry/2)*LEN_W+:LEN_W];
          slot_crc[entry]    <= tc_piece_crc[(entry/2)*CRC_W+:CRC_W];
          slot_tc[entry]     <= 1'b1;
        end
      end
    end
  end

  // offer register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_chan  <= 1'b0;
      offer_slot  <= 1'b0;
      offer_last  <= 1'b0;
    end else begin
      if (offer_accept) begin
        offer_valid <= 1'b0;
      end else if (!offer_valid && offer_pick_valid && !dma_frame_wait) begin
        offer_valid <= 1'b1;
        offer_chan  <= offer_pick;
        offer_slot  <= offer_ptr[ch_entry(offer_pick)];
        offer_last  <= offer_pick;
      end
    end
  end

  assign fsy_frame_valid = offer_valid;
  assign fsy_frame_chan = offer_chan;
  assign fsy_frame_slot = offer_slot;
  assign fsy_frame_bytes = slot_bytes[offer_index[SLOT_INDEX_W-1:0]];
  assign fsy_frame_status = slot_status[offer_index[SLOT_INDEX_W-1:0]];
  assign fsy_frame_crc = slot_crc[offer_index[SLOT_INDEX_W-1:0]];
  assign fsy_frame_tc = slot_tc[offer_index[SLOT_INDEX_W-1:0]];

endmodule
