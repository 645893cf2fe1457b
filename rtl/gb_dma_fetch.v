// Record words of the DMA. A frame's slot is read once, and each word goes
// to the W channel as the CRC runs over it. The two header words follow, so
// that the status word carries the result, while a measurement record sends
// its header first. After an abandoned record the word FIFO keeps only the
// words owed to bursts already on AW, a drain keeps none but a beat already
// shown, and any other owed beat goes out with WSTRB zero.
module gb_dma_fetch (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         st_run,
    input  wire         st_drain,
    input  wire         state_illegal,
    input  wire         take_frame,
    input  wire [ 10:0] fsy_frame_bytes,
    input  wire         rec_start,
    input  wire         rec_abort,
    input  wire         rec_abort_q,
    input  wire         rec_settle,
    input  wire         rec_drop,
    input  wire         rec_wait,
    input  wire         rec_is_frame,
    input  wire         rec_tc,
    input  wire [ 15:0] rec_crc,
    input  wire [  8:0] rec_words,
    input  wire [  0:0] rec_chan,
    input  wire         rec_slot,
    input  wire [  7:0] rec_seq,
    input  wire [  1:0] rec_ring,
    input  wire [ 10:0] rec_bytes,
    input  wire [ 31:0] rec_status,
    input  wire [607:0] rec_meas,
    input  wire         fsy_fb_ack,
    input  wire         fsy_fb_rvalid,
    input  wire [ 31:0] fsy_fb_rdata,
    input  wire         len_open,
    input  wire         wready,
    input  wire [  6:0] owed,
    input  wire [  6:0] owed_next,
    output wire         dma_fb_req,
    output wire [  9:0] dma_fb_addr,
    output wire         dma_frame_done,
    output wire [  0:0] dma_frame_done_chan,
    output wire         dma_frame_done_slot,
    output wire         crc_bad,
    output wire         evt_buf_err_q,
    output wire         fetch_quiet,
    output wire         fetch_done,
    output wire         slot_held_q,
    output wire         w_valid,
    output wire         w_fire,
    output wire [ 31:0] wdata,
    output wire [  3:0] wstrb,
    output wire         wfifo_empty,
    output wire         fill_mode_q
);

  // shared register map, for the record width
  // verilator lint_off UNUSEDPARAM
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DATA_W = 32;
  localparam WORDS_W = 9;
  localparam OWED_W = 7;
  localparam WFIFO_DEPTH = 8;
  localparam WFIFO_PTR_W = 3;
  localparam WFIFO_COUNT_W = 4;
  localparam FRAME_BYTES_W = 11;
  localparam MEAS_INDEX_W = 5;
  localparam HEADER_WORDS = 2;
  localparam [15:0] CRC_INIT = 16'hFFFF;
  localparam [15:0] CRC_POLY = 16'h1021;
  localparam STATUS_CRC_OK = 0;

  integer entry;

  // CRC-16-CCITT, MSB first, over the valid bytes of one word in lane order
  function [15:0] crc_byte;
    input [15:0] crc;
    input [7:0] data;
    integer step;
    reg [15:0] value;
    begin
      value = crc ^ {data, 8'd0};
      for (step = 0; step < 8; step = step + 1) begin
        value = value[15] ? ({value[14:0], 1'b0} ^ CRC_POLY) : {value[14:0], 1'b0};
      end
      crc_byte = value;
    end
  endfunction

  function [15:0] crc_word;
    input [15:0] crc;
    input [DATA_W-1:0] data;
    input [2:0] bytes;
    integer lane;
    reg [15:0] value;
    begin
      value = crc;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (lane < bytes) begin
          value = crc_byte(value, data[lane*8+:8]);
        end
      end
      crc_word = value;
    end
  endfunction

  // frame buffer reads and the CRC over them
  reg [DATA_W-1:0] wfifo[0:WFIFO_DEPTH-1];
  reg [WFIFO_PTR_W-1:0] wfifo_wr_ptr;
  reg [WFIFO_PTR_W-1:0] wfifo_rd_ptr;
  reg [WFIFO_COUNT_W-1:0] wfifo_count;
  reg [WORDS_W-1:0] src_words_left;
  reg [WORDS_W-1:0] src_index;
  reg [WORDS_W-1:0] fetch_left;
  reg [WORDS_W-1:0] fetch_index;
  reg [1:0] fetch_in_flight;
  reg fb_req;
  reg frame_done;
  reg [0:0] frame_done_chan;
  reg frame_done_slot;
  reg [DATA_W-1:0] src_word;
  reg src_push;
  reg [FRAME_BYTES_W-1:0] crc_bytes_left;
  reg evt_buf_err;
  wire fb_fire;
  wire fb_return;
  wire slot_release;
  wire wfifo_pop;
  wire wfifo_push;
  wire [WFIFO_COUNT_W:0] wfifo_claimed;
  wire header_push;
  wire meas_push;
  wire [DATA_W-1:0] header_word;
  wire [2:0] crc_lane_bytes;
  wire payload_read;
  reg [15:0] crc_q;
  reg slot_held;
  reg fill_mode;
  // Only the low bits of the word index select a measurement word.
  // verilator lint_off UNUSEDSIGNAL
  wire [WORDS_W-1:0] meas_index;
  // verilator lint_on UNUSEDSIGNAL

  assign meas_index = src_index - 9'd2;

  // Index values past the record read zero, so that an upset index gives no X.
  localparam MEAS_SLOTS = 1 << MEAS_INDEX_W;
  wire [MEAS_SLOTS*DATA_W-1:0] meas_words = {{(MEAS_SLOTS * DATA_W - MEAS_REC_W) {1'b0}}, rec_meas};

  assign wfifo_claimed = {1'b0, wfifo_count} + {3'd0, fetch_in_flight} + {4'd0, fb_req} +
      {4'd0, src_push};
  assign header_word = (src_index == {WORDS_W{1'b0}}) ?
      {rec_seq, 5'd0, rec_tc, rec_ring, 5'd0, rec_bytes} : rec_status;
  assign payload_read = crc_bytes_left == {FRAME_BYTES_W{1'b0}};
  assign header_push = st_run && !rec_abort_q && src_index < HEADER_WORDS &&
      src_words_left != {WORDS_W{1'b0}} && wfifo_claimed < WFIFO_DEPTH &&
      (!rec_is_frame || payload_read);
  assign meas_push = st_run && !rec_abort_q && !rec_is_frame && src_index >= HEADER_WORDS &&
      src_words_left != {WORDS_W{1'b0}} && wfifo_claimed < WFIFO_DEPTH;
  assign fb_fire = fb_req && fsy_fb_ack;
  assign fb_return = fsy_fb_rvalid && fetch_in_flight != 2'd0;
  assign fetch_quiet = fetch_in_flight == 2'd0 && !fb_req;
  assign crc_lane_bytes = (crc_bytes_left >= 11'd4) ? 3'd4 : crc_bytes_left[2:0];
  assign fetch_done = src_words_left == {WORDS_W{1'b0}} && !src_push &&
      fetch_left == {WORDS_W{1'b0}} && fetch_quiet;

  // A slot goes back once its last payload word is read, when its record is
  // dropped at the check, or once the reads of an abandoned record are in.
  assign slot_release = slot_held && (
      (rec_drop && rec_is_frame) ||
      (st_run && !rec_abort_q && fb_return && fetch_in_flight == 2'd1 &&
       fetch_left == {WORDS_W{1'b0}} && !fb_req) ||
      ((rec_abort_q || st_drain) && fetch_quiet));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_words_left <= {WORDS_W{1'b0}};
      src_index <= {WORDS_W{1'b0}};
      fetch_left <= {WORDS_W{1'b0}};
      fetch_index <= {WORDS_W{1'b0}};
      fetch_in_flight <= 2'd0;
      fb_req <= 1'b0;
      frame_done <= 1'b0;
      frame_done_chan <= 1'b0;
      frame_done_slot <= 1'b0;
      slot_held <= 1'b0;
      src_word <= {DATA_W{1'b0}};
      src_push <= 1'b0;
      crc_q <= CRC_INIT;
      crc_bytes_left <= {FRAME_BYTES_W{1'b0}};
      evt_buf_err <= 1'b0;
    end else begin
      frame_done <= 1'b0;
      src_push <= 1'b0;
      evt_buf_err <= header_push && rec_is_frame && src_index == {WORDS_W{1'b0}} &&
          (rec_tc || rec_status[STATUS_CRC_OK]) && crc_bad;

      if (take_frame) begin
        slot_held <= 1'b1;
        crc_q <= CRC_INIT;
        crc_bytes_left <= fsy_frame_bytes;
      end else if (rec_wait) begin
        slot_held <= 1'b0;
      end else if (slot_release) begin
        slot_held <= 1'b0;
        frame_done <= 1'b1;
        frame_done_chan <= rec_chan;
        frame_done_slot <= rec_slot;
      end

      if (rec_start) begin
        src_words_left <= rec_words;
        src_index <= {WORDS_W{1'b0}};
        fetch_left <= rec_is_frame ? rec_words - 9'd2 : {WORDS_W{1'b0}};
        fetch_index <= {WORDS_W{1'b0}};
      end else if (!take_frame) begin
        if (header_push || meas_push) begin
          src_push <= 1'b1;
          src_word <= header_push ? header_word : meas_words[meas_index[MEAS_INDEX_W-1:0]*DATA_W+:DATA_W];
          src_index <= src_index + 1'b1;
          src_words_left <= src_words_left - 1'b1;
        end
        if (fb_return && st_run && !rec_abort_q) begin
          crc_q <= crc_word(crc_q, fsy_fb_rdata, crc_lane_bytes);
          crc_bytes_left <= crc_bytes_left - {8'd0, crc_lane_bytes};
          src_push <= 1'b1;
          src_word <= fsy_fb_rdata;
          src_words_left <= src_words_left - 1'b1;
        end
        if (fb_fire) begin
          fb_req <= 1'b0;
        end
        if (!fb_req && fetch_left != {WORDS_W{1'b0}} && st_run && !rec_abort_q && rec_is_frame &&
            wfifo_claimed < WFIFO_DEPTH) begin
          fb_req <= 1'b1;
          fetch_left <= fetch_left - 1'b1;
        end
        if (fb_fire) begin
          fetch_index <= fetch_index + 1'b1;
        end
        if (fb_fire && !fb_return) begin
          fetch_in_flight <= fetch_in_flight + 1'b1;
        end else if (!fb_fire && fb_return) begin
          fetch_in_flight <= fetch_in_flight - 1'b1;
        end
      end

      // an abandoned record or a drain stops the reads where they are
      if (rec_abort || state_illegal) begin
        fb_req <= 1'b0;
        fetch_left <= {WORDS_W{1'b0}};
        src_words_left <= {WORDS_W{1'b0}};
      end
    end
  end

  // W words. After an abandoned record the FIFO keeps only the words owed to
  // bursts already on AW, and a drain keeps none but a beat already shown.
  // Beats owed beyond the words kept go out with WSTRB zero.
  wire w_has_word;
  wire [WFIFO_COUNT_W-1:0] wfifo_after_pop;
  wire [OWED_W-1:0] owed_after_beat;
  reg [WFIFO_COUNT_W-1:0] wfifo_keep;

  assign w_has_word = wfifo_count != {WFIFO_COUNT_W{1'b0}};
  assign w_valid = len_open && (w_has_word || fill_mode);
  assign w_fire = w_valid && wready;
  assign wfifo_pop = w_fire && w_has_word;
  assign wfifo_push = src_push && !rec_abort_q && !st_drain && !state_illegal;
  assign wfifo_after_pop = wfifo_count - {{(WFIFO_COUNT_W - 1) {1'b0}}, wfifo_pop};
  assign owed_after_beat = owed - {{(OWED_W - 1) {1'b0}}, w_fire};

  always @(*) begin
    if (state_illegal) begin
      wfifo_keep = (w_valid && !wready && w_has_word) ? {{(WFIFO_COUNT_W - 1) {1'b0}}, 1'b1} :
          {WFIFO_COUNT_W{1'b0}};
    end else if ({{(OWED_W - WFIFO_COUNT_W) {1'b0}}, wfifo_after_pop} > owed_after_beat) begin
      wfifo_keep = owed_after_beat[WFIFO_COUNT_W-1:0];
    end else begin
      wfifo_keep = wfifo_after_pop;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfifo_wr_ptr <= {WFIFO_PTR_W{1'b0}};
      wfifo_rd_ptr <= {WFIFO_PTR_W{1'b0}};
      wfifo_count <= {WFIFO_COUNT_W{1'b0}};
      fill_mode <= 1'b0;
      for (entry = 0; entry < WFIFO_DEPTH; entry = entry + 1) begin
        wfifo[entry] <= {DATA_W{1'b0}};
      end
    end else begin
      if (wfifo_push) begin
        wfifo[wfifo_wr_ptr] <= src_word;
      end
      if (wfifo_pop) begin
        wfifo_rd_ptr <= wfifo_rd_ptr + 1'b1;
      end
      if (state_illegal || rec_settle) begin
        wfifo_count <= wfifo_keep;
        wfifo_wr_ptr <= wfifo_rd_ptr + {{(WFIFO_PTR_W - 1) {1'b0}}, wfifo_pop} +
            wfifo_keep[WFIFO_PTR_W-1:0];
      end else begin
        if (wfifo_push) begin
          wfifo_wr_ptr <= wfifo_wr_ptr + 1'b1;
        end
        if (wfifo_push && !wfifo_pop) begin
          wfifo_count <= wfifo_count + 1'b1;
        end else if (!wfifo_push && wfifo_pop) begin
          wfifo_count <= wfifo_count - 1'b1;
        end
      end
      if ((state_illegal || rec_settle) && owed_after_beat != {OWED_W{1'b0}}) begin
        fill_mode <= 1'b1;
      end else if (owed_next == {OWED_W{1'b0}}) begin
        fill_mode <= 1'b0;
      end
    end
  end


  // A frame's CRC runs over its FECF and ends at zero, a telecommand piece's
  // must equal the CRC that the decoder computed.
  assign crc_bad = crc_q != (rec_tc ? rec_crc : 16'd0);
  assign evt_buf_err_q = evt_buf_err;
  assign slot_held_q = slot_held;
  assign fill_mode_q = fill_mode;
  assign wfifo_empty = !w_has_word;
  assign dma_fb_req = fb_req;
  assign dma_fb_addr = {rec_chan, rec_slot, fetch_index[7:0]};
  assign dma_frame_done = frame_done;
  assign dma_frame_done_chan = frame_done_chan;
  assign dma_frame_done_slot = frame_done_slot;
  assign wdata = w_has_word ? wfifo[wfifo_rd_ptr] : {DATA_W{1'b0}};
  assign wstrb = w_has_word ? 4'hF : 4'h0;

endmodule
