// AXI4 write master that turns frames and measurement records into ring
// records. A record is checked against its ring's free space, then its words
// are fetched into a small FIFO while the burst generator issues addresses cut
// at 16 beats, 4 KB and the ring end. B responses are matched in order, and
// a ring's write pointer moves only when the last burst of a record is back.
module gb_dma #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire reg_dma_enable,
    input wire reg_dma_stop,
    input wire [3*32-1:0] reg_ring_base,
    input wire [3*32-1:0] reg_ring_size,
    input wire [3*32-1:0] reg_ring_rptr,
    input wire [2:0] reg_ring_init,
    output wire [3*32-1:0] dma_ring_wptr,
    output wire [2:0] dma_ring_halted,
    output wire dma_idle,
    output wire [2:0] dma_evt_record,
    output wire [2:0] dma_evt_drop,
    output wire [2:0] dma_evt_error,
    input wire fsy_frame_valid,
    input wire [0:0] fsy_frame_chan,
    input wire fsy_frame_slot,
    input wire [10:0] fsy_frame_bytes,
    input wire [31:0] fsy_frame_status,
    output wire dma_frame_ready,
    output wire dma_frame_done,
    output wire [0:0] dma_frame_done_chan,
    output wire dma_frame_done_slot,
    output wire dma_fb_req,
    output wire [9:0] dma_fb_addr,
    input wire fsy_fb_ack,
    input wire fsy_fb_rvalid,
    input wire [31:0] fsy_fb_rdata,
    input wire meas_rec_valid,
    input wire [255:0] meas_rec_data,
    output wire dma_meas_ready,
    output wire [3:0] awid,
    output wire [31:0] awaddr,
    output wire [7:0] awlen,
    output wire [2:0] awsize,
    output wire [1:0] awburst,
    output wire awlock,
    output wire [3:0] awcache,
    output wire [2:0] awprot,
    output wire awvalid,
    input wire awready,
    output wire [31:0] wdata,
    output wire [3:0] wstrb,
    output wire wlast,
    output wire wvalid,
    input wire wready,
    input wire [3:0] bid,
    input wire [1:0] bresp,
    input wire bvalid,
    output wire bready
);

  // The channel count is kept for a uniform port list, the frame rings are fixed.
  // verilator lint_off UNUSEDPARAM
  localparam CHANNELS = NCH;
  // verilator lint_on UNUSEDPARAM

  // The shared header carries every unit's widths, most unused here.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam RINGS = GB_RING_MAX;
  localparam ADDR_W = GB_AXI_ADDR_W;
  localparam DATA_W = GB_AXI_DATA_W;
  localparam RING_W = 2;
  localparam WORDS_W = 9;
  localparam SEQ_W = 8;
  localparam BURST_MAX = 16;
  localparam LEN_W = 5;
  localparam OUTSTANDING_MAX = 4;
  localparam OUT_W = 3;
  localparam WFIFO_DEPTH = 8;
  localparam WFIFO_PTR_W = 3;
  localparam WFIFO_COUNT_W = 4;
  localparam BFIFO_DEPTH = 4;
  localparam BFIFO_PTR_W = 2;
  localparam [ADDR_W-1:0] MEAS_RECORD_BYTES = 32'd40;
  localparam [15:0] MEAS_PAYLOAD_BYTES = 16'd32;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;
  localparam [2:0] AXI_SIZE_WORD = 3'd2;
  localparam [1:0] AXI_BURST_INCR = 2'd1;
  localparam [ADDR_W-1:0] WORD_MASK = 32'hFFFF_FFFC;

  localparam [1:0] REC_IDLE = 2'd0;
  localparam [1:0] REC_CHECK = 2'd1;
  localparam [1:0] REC_RUN = 2'd2;

  integer ring;

  // ring registers
  wire [ADDR_W-1:0] ring_base[0:RINGS-1];
  wire [ADDR_W-1:0] ring_size[0:RINGS-1];
  wire [ADDR_W-1:0] ring_rptr[0:RINGS-1];
  reg [ADDR_W-1:0] ring_wptr[0:RINGS-1];
  reg [ADDR_W-1:0] ring_iptr[0:RINGS-1];
  reg [SEQ_W-1:0] ring_seq[0:RINGS-1];
  reg [RINGS-1:0] ring_epoch;
  reg [RINGS-1:0] ring_halted;
  reg [RINGS-1:0] ring_error_seen;

  // responses expected, in burst order
  reg [RING_W-1:0] bq_ring[0:BFIFO_DEPTH-1];
  reg bq_last[0:BFIFO_DEPTH-1];
  reg bq_epoch[0:BFIFO_DEPTH-1];
  reg [ADDR_W-1:0] bq_end[0:BFIFO_DEPTH-1];
  reg [BFIFO_PTR_W-1:0] bq_wr_ptr;
  reg [BFIFO_PTR_W-1:0] bq_rd_ptr;

  // Ring index 3 is never produced, so it decodes like ring 2 and no fourth
  // entry is built.
  function [ADDR_W-1:0] ring_word;
    input [RING_W-1:0] select;
    input [ADDR_W-1:0] word0;
    input [ADDR_W-1:0] word1;
    input [ADDR_W-1:0] word2;
    begin
      case (select)
        2'd0: ring_word = word0;
        2'd1: ring_word = word1;
        default: ring_word = word2;
      endcase
    end
  endfunction

  function [SEQ_W-1:0] ring_seq_word;
    input [RING_W-1:0] select;
    input [SEQ_W-1:0] word0;
    input [SEQ_W-1:0] word1;
    input [SEQ_W-1:0] word2;
    begin
      case (select)
        2'd0: ring_seq_word = word0;
        2'd1: ring_seq_word = word1;
        default: ring_seq_word = word2;
      endcase
    end
  endfunction

  function ring_bit;
    input [RING_W-1:0] select;
    input [RINGS-1:0] bits;
    begin
      case (select)
        2'd0: ring_bit = bits[0];
        2'd1: ring_bit = bits[1];
        default: ring_bit = bits[2];
      endcase
    end
  endfunction

  genvar ring_g;
  generate
    for (ring_g = 0; ring_g < RINGS; ring_g = ring_g + 1) begin : g_ring
      assign ring_base[ring_g] = reg_ring_base[ring_g*32+:32] & WORD_MASK;
      assign ring_size[ring_g] = reg_ring_size[ring_g*32+:32] & WORD_MASK;
      assign ring_rptr[ring_g] = reg_ring_rptr[ring_g*32+:32] & WORD_MASK;
      assign dma_ring_wptr[ring_g*32+:32] = ring_wptr[ring_g];
    end
  endgenerate

  // record intake
  reg [1:0] rec_state;
  reg rec_is_frame;
  reg [RING_W-1:0] rec_ring;
  reg [0:0] rec_chan;
  reg rec_slot;
  reg [10:0] rec_bytes;
  reg [31:0] rec_status;
  reg [255:0] rec_meas;
  reg rec_prefer_meas;
  reg [ADDR_W-1:0] rec_record_bytes;
  wire start_allowed;
  wire take_frame;
  wire take_meas;
  wire [10:0] frame_payload_bytes;
  wire [ADDR_W-1:0] frame_record_bytes;
  wire chk_hold;
  wire [ADDR_W-1:0] ring_iptr_next;
  reg [SEQ_W-1:0] rec_seq;
  wire [ADDR_W-1:0] chk_room;
  wire [ADDR_W:0] chk_room_signed;
  wire chk_fits;
  wire rec_drop;
  wire rec_start;
  wire rec_done;
  wire [RING_W-1:0] chk_ring;

  assign start_allowed = reg_dma_enable && !reg_dma_stop && rec_state == REC_IDLE;
  assign take_frame = start_allowed && fsy_frame_valid && (!meas_rec_valid || !rec_prefer_meas);
  assign take_meas = start_allowed && meas_rec_valid && !take_frame;
  assign frame_payload_bytes = (fsy_frame_bytes + 11'd3) & 11'h7FC;
  assign frame_record_bytes = {21'd0, frame_payload_bytes};
  assign chk_ring = rec_ring;

  // fields of the ring being checked
  wire [ADDR_W-1:0] chk_size = ring_word(chk_ring, ring_size[0], ring_size[1], ring_size[2]);
  wire [ADDR_W-1:0] chk_rptr = ring_word(chk_ring, ring_rptr[0], ring_rptr[1], ring_rptr[2]);
  wire [ADDR_W-1:0] chk_iptr = ring_word(chk_ring, ring_iptr[0], ring_iptr[1], ring_iptr[2]);
  wire [SEQ_W-1:0] chk_seq = ring_seq_word(chk_ring, ring_seq[0], ring_seq[1], ring_seq[2]);
  wire chk_halted = ring_bit(chk_ring, ring_halted);
  wire chk_epoch = ring_bit(chk_ring, ring_epoch);

  // free = (rptr - iptr - 4) mod size, one word kept free
  assign chk_room_signed = {1'b0, chk_rptr} - {1'b0, chk_iptr} - 33'd4;
  assign chk_room = chk_room_signed[ADDR_W] ? chk_room_signed[ADDR_W-1:0] + chk_size :
      chk_room_signed[ADDR_W-1:0];
  assign chk_fits = (chk_size >= 32'd8) && (rec_record_bytes <= chk_room);

  // A drop waits a cycle if the ring's record completes now, to keep both pulses.
  assign chk_hold = bvalid && bq_last[bq_rd_ptr] && bq_ring[bq_rd_ptr] == chk_ring;
  assign rec_drop = rec_state == REC_CHECK && !chk_hold && (chk_halted || !chk_fits);
  assign rec_start = rec_state == REC_CHECK && !chk_hold && !rec_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= REC_IDLE;
      rec_is_frame <= 1'b0;
      rec_ring <= {RING_W{1'b0}};
      rec_chan <= 1'b0;
      rec_slot <= 1'b0;
      rec_bytes <= 11'd0;
      rec_status <= 32'd0;
      rec_meas <= 256'd0;
      rec_prefer_meas <= 1'b0;
      rec_record_bytes <= {ADDR_W{1'b0}};
      rec_seq <= {SEQ_W{1'b0}};
    end else begin
      if (rec_start) begin
        rec_seq <= chk_seq;
      end
      case (rec_state)
        REC_IDLE: begin
          if (take_frame) begin
            rec_state <= REC_CHECK;
            rec_is_frame <= 1'b1;
            rec_ring <= {1'b0, fsy_frame_chan};
            rec_chan <= fsy_frame_chan;
            rec_slot <= fsy_frame_slot;
            rec_bytes <= fsy_frame_bytes;
            rec_status <= fsy_frame_status;
            rec_record_bytes <= frame_record_bytes + 32'd8;
            rec_prefer_meas <= 1'b1;
          end else if (take_meas) begin
            rec_state <= REC_CHECK;
            rec_is_frame <= 1'b0;
            rec_ring <= 2'd2;
            rec_bytes <= MEAS_PAYLOAD_BYTES[10:0];
            rec_status <= 32'd0;
            rec_meas <= meas_rec_data;
            rec_record_bytes <= MEAS_RECORD_BYTES;
            rec_prefer_meas <= 1'b0;
          end
        end
        REC_CHECK: begin
          if (rec_drop) begin
            rec_state <= REC_IDLE;
          end else if (rec_start) begin
            rec_state <= REC_RUN;
          end
        end
        REC_RUN: begin
          if (rec_done) begin
            rec_state <= REC_IDLE;
          end
        end
        default: rec_state <= REC_IDLE;
      endcase
    end
  end

  // burst generator
  reg [ADDR_W-1:0] aw_offset;
  reg [WORDS_W-1:0] aw_words_left;
  reg [RING_W-1:0] aw_ring;
  reg aw_epoch;
  reg [ADDR_W-1:0] aw_end;
  reg aw_valid;
  reg [ADDR_W-1:0] aw_addr;
  reg [LEN_W-1:0] aw_len;
  reg aw_last;
  reg [OUT_W-1:0] outstanding;
  wire [ADDR_W-1:0] aw_next_addr;
  wire [10:0] aw_to_page;
  wire [ADDR_W-1:0] aw_to_end;
  reg [LEN_W-1:0] aw_pick;
  wire aw_issue;
  wire aw_fire;
  wire b_fire;
  // A fixed AWID makes BID redundant, and only bit 1 of BRESP marks an error.
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] b_id_unused;
  wire b_resp_low_unused;
  wire [LEN_W-1:0] aw_len_minus_one;
  wire [WORDS_W-1:0] meas_index;
  // verilator lint_on UNUSEDSIGNAL

  assign b_id_unused = bid;
  assign b_resp_low_unused = bresp[0];
  wire [ADDR_W-1:0] aw_offset_next;
  wire aw_room;

  wire [ADDR_W-1:0] aw_base = ring_word(aw_ring, ring_base[0], ring_base[1], ring_base[2]);
  wire [ADDR_W-1:0] aw_size = ring_word(aw_ring, ring_size[0], ring_size[1], ring_size[2]);

  assign aw_next_addr = aw_base + aw_offset;
  assign aw_to_page = 11'd1024 - {1'b0, aw_next_addr[11:2]};
  assign aw_to_end = (aw_size - aw_offset) >> 2;

  always @(*) begin
    aw_pick = BURST_MAX[LEN_W-1:0];
    if ({{(ADDR_W - WORDS_W) {1'b0}}, aw_words_left} < {{(ADDR_W - LEN_W) {1'b0}}, aw_pick}) begin
      aw_pick = aw_words_left[LEN_W-1:0];
    end
    if ({21'd0, aw_to_page} < {{(ADDR_W - LEN_W) {1'b0}}, aw_pick}) begin
      aw_pick = aw_to_page[LEN_W-1:0];
    end
    if (aw_to_end < {{(ADDR_W - LEN_W) {1'b0}}, aw_pick}) begin
      aw_pick = aw_to_end[LEN_W-1:0];
    end
  end

  assign aw_room = (outstanding + {2'd0, aw_valid}) < OUTSTANDING_MAX[OUT_W-1:0];
  assign aw_issue = rec_state == REC_RUN && aw_words_left != {WORDS_W{1'b0}} && !aw_valid && aw_room;
  assign aw_fire = aw_valid && awready;
  assign aw_offset_next = aw_offset + {{(ADDR_W - LEN_W - 2) {1'b0}}, aw_pick, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_offset <= {ADDR_W{1'b0}};
      aw_words_left <= {WORDS_W{1'b0}};
      aw_ring <= {RING_W{1'b0}};
      aw_epoch <= 1'b0;
      aw_end <= {ADDR_W{1'b0}};
      aw_valid <= 1'b0;
      aw_addr <= {ADDR_W{1'b0}};
      aw_len <= {LEN_W{1'b0}};
      aw_last <= 1'b0;
    end else begin
      if (rec_start) begin
        aw_offset <= chk_iptr;
        aw_words_left <= rec_record_bytes[WORDS_W+1:2];
        aw_ring <= chk_ring;
        aw_epoch <= chk_epoch;
        aw_end <= ring_iptr_next;
      end else if (aw_issue) begin
        aw_valid <= 1'b1;
        aw_addr <= aw_next_addr;
        aw_len <= aw_pick;
        aw_last <= aw_words_left == {{(WORDS_W - LEN_W) {1'b0}}, aw_pick};
        aw_words_left <= aw_words_left - {{(WORDS_W - LEN_W) {1'b0}}, aw_pick};
        aw_offset <= (aw_offset_next == aw_size) ? {ADDR_W{1'b0}} : aw_offset_next;
      end
      if (aw_fire) begin
        aw_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {OUT_W{1'b0}};
    end else if (aw_fire && !b_fire) begin
      outstanding <= outstanding + 1'b1;
    end else if (!aw_fire && b_fire) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  // ring pointer after the record
  wire [ADDR_W-1:0] iptr_sum;

  assign iptr_sum = chk_iptr + rec_record_bytes;
  assign ring_iptr_next = (iptr_sum >= chk_size) ? iptr_sum - chk_size : iptr_sum;

  // burst lengths waiting for their W beats
  reg [LEN_W-1:0] len_fifo[0:BFIFO_DEPTH-1];
  reg [BFIFO_PTR_W-1:0] len_wr_ptr;
  reg [BFIFO_PTR_W-1:0] len_rd_ptr;
  reg [BFIFO_PTR_W:0] len_count;
  wire w_burst_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wr_ptr <= {BFIFO_PTR_W{1'b0}};
      len_rd_ptr <= {BFIFO_PTR_W{1'b0}};
      len_count  <= {(BFIFO_PTR_W + 1) {1'b0}};
      for (ring = 0; ring < BFIFO_DEPTH; ring = ring + 1) begin
        len_fifo[ring] <= {LEN_W{1'b0}};
      end
    end else begin
      if (aw_fire) begin
        len_fifo[len_wr_ptr] <= aw_len;
        len_wr_ptr <= len_wr_ptr + 1'b1;
      end
      if (w_burst_end) begin
        len_rd_ptr <= len_rd_ptr + 1'b1;
      end
      if (aw_fire && !w_burst_end) begin
        len_count <= len_count + 1'b1;
      end else if (!aw_fire && w_burst_end) begin
        len_count <= len_count - 1'b1;
      end
    end
  end

  // responses expected, in burst order

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wr_ptr <= {BFIFO_PTR_W{1'b0}};
      for (ring = 0; ring < BFIFO_DEPTH; ring = ring + 1) begin
        bq_ring[ring]  <= {RING_W{1'b0}};
        bq_last[ring]  <= 1'b0;
        bq_epoch[ring] <= 1'b0;
        bq_end[ring]   <= {ADDR_W{1'b0}};
      end
    end else if (aw_fire) begin
      bq_ring[bq_wr_ptr] <= aw_ring;
      bq_last[bq_wr_ptr] <= aw_last;
      bq_epoch[bq_wr_ptr] <= aw_epoch;
      bq_end[bq_wr_ptr] <= aw_end;
      bq_wr_ptr <= bq_wr_ptr + 1'b1;
    end
  end

  // record words: header, then payload from the frame buffer or the record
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
  wire fb_fire;
  wire wfifo_pop;
  wire [WFIFO_COUNT_W:0] wfifo_claimed;
  wire header_push;
  wire meas_push;
  wire [DATA_W-1:0] header_word;

  assign meas_index = src_index - 9'd2;

  assign wfifo_claimed = {1'b0, wfifo_count} + {3'd0, fetch_in_flight} + {4'd0, fb_req} +
      {4'd0, src_push};
  assign header_word = (src_index == {WORDS_W{1'b0}}) ?
      {rec_seq, 6'd0, rec_ring, 5'd0, rec_bytes} : rec_status;
  assign header_push = rec_state == REC_RUN && src_index < 2 && src_words_left != {WORDS_W{1'b0}} &&
      wfifo_claimed < WFIFO_DEPTH;
  assign meas_push = rec_state == REC_RUN && !rec_is_frame && src_index >= 2 &&
      src_words_left != {WORDS_W{1'b0}} && wfifo_claimed < WFIFO_DEPTH;
  assign fb_fire = fb_req && fsy_fb_ack;
  assign rec_done = rec_state == REC_RUN && src_words_left == {WORDS_W{1'b0}} && !src_push &&
      fetch_left == {WORDS_W{1'b0}} && fetch_in_flight == 2'd0 && !fb_req &&
      aw_words_left == {WORDS_W{1'b0}} && !aw_valid;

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
      src_word <= {DATA_W{1'b0}};
      src_push <= 1'b0;
    end else begin
      frame_done <= 1'b0;
      src_push   <= 1'b0;
      if (rec_drop && rec_is_frame) begin
        frame_done <= 1'b1;
        frame_done_chan <= rec_chan;
        frame_done_slot <= rec_slot;
      end
      if (rec_start) begin
        src_words_left <= rec_record_bytes[WORDS_W+1:2];
        src_index <= {WORDS_W{1'b0}};
        fetch_left <= rec_is_frame ? rec_record_bytes[WORDS_W+1:2] - 9'd2 : {WORDS_W{1'b0}};
        fetch_index <= {WORDS_W{1'b0}};
      end else begin
        if (header_push || meas_push) begin
          src_push <= 1'b1;
          src_word <= header_push ? header_word : rec_meas[meas_index[2:0]*32+:32];
          src_index <= src_index + 1'b1;
          src_words_left <= src_words_left - 1'b1;
        end
        if (fsy_fb_rvalid && fetch_in_flight != 2'd0) begin
          src_push <= 1'b1;
          src_word <= fsy_fb_rdata;
          src_words_left <= src_words_left - 1'b1;
          if (fetch_in_flight == 2'd1 && fetch_left == {WORDS_W{1'b0}} && !fb_req) begin
            frame_done <= 1'b1;
            frame_done_chan <= rec_chan;
            frame_done_slot <= rec_slot;
          end
        end
        if (fb_fire) begin
          fb_req <= 1'b0;
        end
        if (rec_state == REC_RUN && rec_is_frame && src_index >= 2 && !fb_req &&
            fetch_left != {WORDS_W{1'b0}} && wfifo_claimed < WFIFO_DEPTH) begin
          fb_req <= 1'b1;
          fetch_left <= fetch_left - 1'b1;
        end
        if (fb_fire) begin
          fetch_index <= fetch_index + 1'b1;
        end
        if (fb_fire && !(fsy_fb_rvalid && fetch_in_flight != 2'd0)) begin
          fetch_in_flight <= fetch_in_flight + 1'b1;
        end else if (!fb_fire && fsy_fb_rvalid && fetch_in_flight != 2'd0) begin
          fetch_in_flight <= fetch_in_flight - 1'b1;
        end
      end
    end
  end

  // header and payload words never meet in one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfifo_wr_ptr <= {WFIFO_PTR_W{1'b0}};
      wfifo_rd_ptr <= {WFIFO_PTR_W{1'b0}};
      wfifo_count  <= {WFIFO_COUNT_W{1'b0}};
      for (ring = 0; ring < WFIFO_DEPTH; ring = ring + 1) begin
        wfifo[ring] <= {DATA_W{1'b0}};
      end
    end else begin
      if (src_push) begin
        wfifo[wfifo_wr_ptr] <= src_word;
        wfifo_wr_ptr <= wfifo_wr_ptr + 1'b1;
      end
      if (wfifo_pop) begin
        wfifo_rd_ptr <= wfifo_rd_ptr + 1'b1;
      end
      if (src_push && !wfifo_pop) begin
        wfifo_count <= wfifo_count + 1'b1;
      end else if (!src_push && wfifo_pop) begin
        wfifo_count <= wfifo_count - 1'b1;
      end
    end
  end

  // W beats
  reg [LEN_W-1:0] w_beat;
  wire w_valid;
  wire w_last;

  assign w_valid = wfifo_count != {WFIFO_COUNT_W{1'b0}} && len_count != {(BFIFO_PTR_W + 1) {1'b0}};
  assign w_last = (w_beat + 1'b1) == len_fifo[len_rd_ptr];
  assign wfifo_pop = w_valid && wready;
  assign w_burst_end = wfifo_pop && w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= {LEN_W{1'b0}};
    end else if (wfifo_pop) begin
      w_beat <= w_last ? {LEN_W{1'b0}} : w_beat + 1'b1;
    end
  end

  // B responses and ring pointers
  reg [RINGS-1:0] evt_record;
  reg [RINGS-1:0] evt_drop;
  reg [RINGS-1:0] evt_error;
  wire b_error;
  wire [RING_W-1:0] b_ring;
  wire b_last;
  wire b_stale;

  assign b_fire  = bvalid;
  assign b_error = bresp[1];
  assign b_ring  = bq_ring[bq_rd_ptr];
  assign b_last  = bq_last[bq_rd_ptr];
  assign b_stale = bq_epoch[bq_rd_ptr] != ring_bit(b_ring, ring_epoch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_rd_ptr <= {BFIFO_PTR_W{1'b0}};
      evt_record <= {RINGS{1'b0}};
      evt_drop <= {RINGS{1'b0}};
      evt_error <= {RINGS{1'b0}};
      ring_epoch <= {RINGS{1'b0}};
      ring_halted <= {RINGS{1'b0}};
      ring_error_seen <= {RINGS{1'b0}};
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        ring_wptr[ring] <= {ADDR_W{1'b0}};
        ring_iptr[ring] <= {ADDR_W{1'b0}};
        ring_seq[ring]  <= {SEQ_W{1'b0}};
      end
    end else begin
      evt_record <= {RINGS{1'b0}};
      evt_drop   <= {RINGS{1'b0}};
      evt_error  <= {RINGS{1'b0}};
      if (b_fire) begin
        bq_rd_ptr <= bq_rd_ptr + 1'b1;
      end
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        if (rec_drop && chk_ring == ring[RING_W-1:0]) begin
          evt_drop[ring] <= 1'b1;
        end
        if (rec_start && chk_ring == ring[RING_W-1:0]) begin
          ring_iptr[ring] <= ring_iptr_next;
          ring_seq[ring]  <= ring_seq[ring] + 1'b1;
        end
        if (b_fire && b_ring == ring[RING_W-1:0]) begin
          if (b_error && !ring_halted[ring] && !b_stale) begin
            ring_halted[ring] <= 1'b1;
            evt_error[ring]   <= 1'b1;
          end
          if (b_last) begin
            ring_error_seen[ring] <= 1'b0;
            if (b_error || ring_error_seen[ring] || ring_halted[ring] || b_stale) begin
              evt_drop[ring] <= 1'b1;
            end else begin
              evt_record[ring] <= 1'b1;
              ring_wptr[ring]  <= bq_end[bq_rd_ptr];
            end
          end else if (b_error) begin
            ring_error_seen[ring] <= 1'b1;
          end
        end
        // Software rewrote the ring, so records still in flight become stale.
        if (reg_ring_init[ring]) begin
          ring_wptr[ring] <= {ADDR_W{1'b0}};
          ring_iptr[ring] <= {ADDR_W{1'b0}};
          ring_seq[ring] <= {SEQ_W{1'b0}};
          ring_halted[ring] <= 1'b0;
          ring_epoch[ring] <= ~ring_epoch[ring];
        end
      end
    end
  end

  assign dma_ring_halted = ring_halted;
  assign dma_idle = rec_state == REC_IDLE && outstanding == {OUT_W{1'b0}} && !aw_valid &&
      wfifo_count == {WFIFO_COUNT_W{1'b0}};
  assign dma_evt_record = evt_record;
  assign dma_evt_drop = evt_drop;
  assign dma_evt_error = evt_error;
  assign dma_frame_ready = take_frame;
  assign dma_meas_ready = take_meas;
  assign dma_frame_done = frame_done;
  assign dma_frame_done_chan = frame_done_chan;
  assign dma_frame_done_slot = frame_done_slot;
  assign dma_fb_req = fb_req;
  assign dma_fb_addr = {rec_chan, rec_slot, fetch_index[7:0]};

  assign awid = 4'd0;
  assign awaddr = aw_addr;
  assign aw_len_minus_one = aw_len - 1'b1;
  assign awlen = {4'd0, aw_len_minus_one[3:0]};
  assign awsize = AXI_SIZE_WORD;
  assign awburst = AXI_BURST_INCR;
  assign awlock = 1'b0;
  assign awcache = AXI_CACHE;
  assign awprot = AXI_PROT;
  assign awvalid = aw_valid;
  assign wdata = wfifo[wfifo_rd_ptr];
  assign wstrb = 4'hF;
  assign wlast = w_last;
  assign wvalid = w_valid;
  assign bready = 1'b1;

endmodule
