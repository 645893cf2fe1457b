// AXI4 write master that writes frames and measurement records into rings.
// A record is checked against its ring, then the burst generator issues
// addresses cut at 16 beats, 4 KB and the ring end while gb_dma_fetch supplies
// the words, and the write pointer moves when the record's last B is back.
// A telecommand piece that does not fit goes back to frame sync to wait.
// An illegal record state drains every owed beat before the unit goes idle.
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
    input wire [2:0] reg_ring_par_err,
    output wire [3*32-1:0] dma_ring_wptr,
    output wire [2:0] dma_ring_halted,
    output wire [2:0] dma_ring_range_halt,
    output wire [2:0] dma_ring_par_halt,
    output wire dma_idle,
    output wire [2:0] dma_evt_record,
    output wire [2:0] dma_evt_drop,
    output wire [2:0] dma_evt_error,
    output wire dma_evt_buf_err,
    output wire dma_illegal,
    input wire fsy_frame_valid,
    input wire [0:0] fsy_frame_chan,
    input wire fsy_frame_slot,
    input wire [10:0] fsy_frame_bytes,
    input wire [31:0] fsy_frame_status,
    input wire [15:0] fsy_frame_crc,
    input wire fsy_frame_tc,
    output wire dma_frame_ready,
    output wire dma_frame_wait,
    output wire dma_frame_done,
    output wire [0:0] dma_frame_done_chan,
    output wire dma_frame_done_slot,
    output wire dma_fb_req,
    output wire [9:0] dma_fb_addr,
    input wire fsy_fb_ack,
    input wire fsy_fb_rvalid,
    input wire [31:0] fsy_fb_rdata,
    input wire meas_rec_valid,
    input wire [607:0] meas_rec_data,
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

  // The shared headers carry every unit's widths and fields, most unused here.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam RINGS = GB_RING_MAX;
  localparam ADDR_W = GB_AXI_ADDR_W;
  localparam DATA_W = GB_AXI_DATA_W;
  localparam PTR_W = ADDR_W - 2;
  localparam RING_W = 2;
  localparam WORDS_W = 9;
  localparam SEQ_W = 8;
  localparam LEN_W = 5;
  localparam OUTSTANDING_MAX = 4;
  localparam OUT_W = 3;
  localparam OWED_W = 7;
  localparam HEADER_WORDS = 2;
  localparam WORD_BYTES = 4;
  localparam [15:0] MEAS_PAYLOAD_BYTES = MEAS_WORDS * WORD_BYTES;
  localparam [ADDR_W-1:0] MEAS_RECORD_BYTES = (MEAS_WORDS + HEADER_WORDS) * WORD_BYTES;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;
  localparam [2:0] AXI_SIZE_WORD = 3'd2;
  localparam [1:0] AXI_BURST_INCR = 2'd1;
  localparam [ADDR_W-1:0] WORD_MASK = 32'hFFFF_FFFC;
  localparam STATUS_CRC_OK = 0;

  // One-hot record states, so that any single upset gives an illegal value.
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'b0001;
  localparam [ST_W-1:0] ST_CHECK = 4'b0010;
  localparam [ST_W-1:0] ST_RUN = 4'b0100;
  localparam [ST_W-1:0] ST_DRAIN = 4'b1000;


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

  // ring registers
  wire [ADDR_W-1:0] ring_base[0:RINGS-1];
  wire [ADDR_W-1:0] ring_size[0:RINGS-1];
  wire [ADDR_W-1:0] ring_rptr[0:RINGS-1];
  wire [ADDR_W-1:0] ring_iptr[0:RINGS-1];
  wire [SEQ_W-1:0] ring_seq[0:RINGS-1];
  wire [RINGS*PTR_W-1:0] ring_wptr_words;
  wire [RINGS*PTR_W-1:0] ring_iptr_words;
  wire [RINGS*SEQ_W-1:0] ring_seq_flat;
  wire [RINGS-1:0] ring_epoch;
  wire [RINGS-1:0] ring_halted;

  genvar ring_g;
  generate
    for (ring_g = 0; ring_g < RINGS; ring_g = ring_g + 1) begin : g_ring
      assign ring_base[ring_g] = reg_ring_base[ring_g*32+:32] & WORD_MASK;
      assign ring_size[ring_g] = reg_ring_size[ring_g*32+:32] & WORD_MASK;
      assign ring_rptr[ring_g] = reg_ring_rptr[ring_g*32+:32] & WORD_MASK;
      assign ring_iptr[ring_g] = {ring_iptr_words[ring_g*PTR_W+:PTR_W], 2'b00};
      assign ring_seq[ring_g] = ring_seq_flat[ring_g*SEQ_W+:SEQ_W];
      assign dma_ring_wptr[ring_g*32+:32] = {ring_wptr_words[ring_g*PTR_W+:PTR_W], 2'b00};
    end
  endgenerate

  // burst queues and beat counts, in gb_dma_queue
  wire [OUT_W-1:0] outstanding;
  wire [OWED_W-1:0] owed;
  wire [OWED_W-1:0] owed_next;
  wire [RING_W-1:0] bq_head_ring;
  wire bq_head_last;
  wire bq_head_epoch;
  wire [PTR_W-1:0] bq_head_end;
  wire bq_newest_at_head;
  wire len_open;
  wire w_last;

  // record intake
  reg [ST_W-1:0] rec_state;
  reg rec_is_frame;
  reg [RING_W-1:0] rec_ring;
  reg [0:0] rec_chan;
  reg rec_slot;
  reg [10:0] rec_bytes;
  reg [31:0] rec_status;
  reg rec_tc;
  reg [15:0] rec_crc;
  reg [MEAS_REC_W-1:0] rec_meas;
  reg rec_prefer_meas;
  reg [ADDR_W-1:0] rec_record_bytes;
  reg [SEQ_W-1:0] rec_seq;
  reg rec_open;
  reg rec_any_burst;
  reg rec_abort_q;
  wire slot_held;
  wire fill_mode;
  wire state_legal;
  wire state_illegal;
  wire start_allowed;
  wire take_frame;
  wire take_meas;
  wire [10:0] frame_payload_bytes;
  wire [ADDR_W-1:0] frame_record_bytes;
  wire chk_hold;
  wire [ADDR_W-1:0] ring_iptr_next;
  wire [ADDR_W-1:0] chk_room;
  wire [ADDR_W:0] chk_room_signed;
  wire chk_fits;
  wire rec_drop;
  wire rec_wait;
  wire rec_start;
  wire rec_done;
  wire rec_settle;
  wire rec_abort;
  wire drain_done;
  wire crc_bad;
  wire [31:0] rec_status_word;
  wire [RING_W-1:0] chk_ring;

  assign state_legal = rec_state == ST_IDLE || rec_state == ST_CHECK || rec_state == ST_RUN ||
      rec_state == ST_DRAIN;
  assign state_illegal = !state_legal;

  assign start_allowed = reg_dma_enable && !reg_dma_stop && rec_state == ST_IDLE && !fill_mode;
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
  wire chk_halted = ring_bit(chk_ring, ring_halted) || ring_bit(chk_ring, reg_ring_par_err);
  wire chk_epoch = ring_bit(chk_ring, ring_epoch);

  // free = (rptr - iptr - 4) mod size, one word kept free
  assign chk_room_signed = {1'b0, chk_rptr} - {1'b0, chk_iptr} - 33'd4;
  assign chk_room = chk_room_signed[ADDR_W] ? chk_room_signed[ADDR_W-1:0] + chk_size :
      chk_room_signed[ADDR_W-1:0];
  assign chk_fits = (chk_size >= 32'd8) && (rec_record_bytes <= chk_room);

  // A drop waits a cycle if the ring's record completes now, to keep both pulses.
  // A telecommand piece without room is handed back in its first check cycle,
  // because frame sync holds back its next offer for that cycle only.
  assign chk_hold = bvalid && bq_head_last && bq_head_ring == chk_ring;
  assign rec_wait = rec_state == ST_CHECK && rec_tc && !chk_halted && !chk_fits;
  assign rec_drop = rec_state == ST_CHECK && !chk_hold && (chk_halted || (!chk_fits && !rec_tc));
  assign rec_start = rec_state == ST_CHECK && !chk_hold && !rec_drop && !rec_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= ST_IDLE;
      rec_is_frame <= 1'b0;
      rec_ring <= {RING_W{1'b0}};
      rec_chan <= 1'b0;
      rec_slot <= 1'b0;
      rec_bytes <= 11'd0;
      rec_status <= 32'd0;
      rec_tc <= 1'b0;
      rec_crc <= 16'd0;
      rec_meas <= {MEAS_REC_W{1'b0}};
      rec_prefer_meas <= 1'b0;
      rec_record_bytes <= {ADDR_W{1'b0}};
      rec_seq <= {SEQ_W{1'b0}};
    end else begin
      if (rec_start) begin
        rec_seq <= chk_seq;
      end
      if (state_illegal) begin
        rec_state <= ST_DRAIN;
      end else begin
        case (rec_state)
          ST_IDLE: begin
            if (take_frame) begin
              rec_state <= ST_CHECK;
              rec_is_frame <= 1'b1;
              rec_ring <= {1'b0, fsy_frame_chan};
              rec_chan <= fsy_frame_chan;
              rec_slot <= fsy_frame_slot;
              rec_bytes <= fsy_frame_bytes;
              rec_status <= fsy_frame_status;
              rec_tc <= fsy_frame_tc;
              rec_crc <= fsy_frame_crc;
              rec_record_bytes <= frame_record_bytes + 32'd8;
              rec_prefer_meas <= 1'b1;
            end else if (take_meas) begin
              rec_state <= ST_CHECK;
              rec_is_frame <= 1'b0;
              rec_ring <= RING_MEAS;
              rec_bytes <= MEAS_PAYLOAD_BYTES[10:0];
              rec_status <= 32'd0;
              rec_tc <= 1'b0;
              rec_meas <= meas_rec_data;
              rec_record_bytes <= MEAS_RECORD_BYTES;
              rec_prefer_meas <= 1'b0;
            end
          end
          ST_CHECK: begin
            if (rec_drop || rec_wait) begin
              rec_state <= ST_IDLE;
            end else if (rec_start) begin
              rec_state <= ST_RUN;
            end
          end
          ST_RUN: begin
            if (rec_done || rec_settle) begin
              rec_state <= ST_IDLE;
            end
          end
          default: begin
            if (drain_done) begin
              rec_state <= ST_IDLE;
            end
          end
        endcase
      end
    end
  end

  // The buffer-error bit follows the check of the payload read, which is
  // complete before the status word is fetched. A frame is checked only if
  // frame sync passed its CRC, a telecommand piece always.
  assign rec_status_word = rec_status |
      ({31'd0, rec_is_frame && (rec_tc || rec_status[STATUS_CRC_OK]) && crc_bad} <<
       FRAME_STATUS_BUF_ERROR);

  // burst generator
  wire [PTR_W-1:0] aw_offset_q;
  reg [PTR_W-1:0] aw_offset_next;
  wire [PTR_W-1:0] aw_addr_q;
  reg [PTR_W-1:0] aw_addr_next;
  wire [WORDS_W-1:0] aw_words_left;
  reg [WORDS_W-1:0] aw_words_left_next;
  reg [RING_W-1:0] aw_ring;
  reg aw_epoch;
  reg aw_valid;
  reg [LEN_W-1:0] aw_len;
  reg aw_last;
  wire [LEN_W-1:0] aw_pick;
  wire aw_in_range;
  wire [PTR_W-1:0] aw_addr_words;
  wire [PTR_W-1:0] aw_offset_step;
  wire aw_par_err;
  wire aw_want;
  wire aw_issue;
  wire aw_range_fail;
  wire aw_abort_par;
  wire aw_init;
  wire aw_abort_init;
  wire aw_fire;
  wire b_fire;
  wire w_fire;
  // A fixed AWID makes BID redundant, and only bit 1 of BRESP marks an error.
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] b_id_unused;
  wire b_resp_low_unused;
  wire [LEN_W-1:0] aw_len_minus_one;
  // verilator lint_on UNUSEDSIGNAL

  assign b_id_unused = bid;
  assign b_resp_low_unused = bresp[0];
  wire aw_room;
  wire [ADDR_W:0] chk_payload_sum;
  wire [ADDR_W-1:0] chk_payload_offset;

  gb_vote_reg #(
      .W(PTR_W)
  ) u_aw_offset (
      .clk  (clk),
      .rst_n(rst_n),
      .next (aw_offset_next),
      .q    (aw_offset_q)
  );

  gb_vote_reg #(
      .W(PTR_W)
  ) u_aw_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .next (aw_addr_next),
      .q    (aw_addr_q)
  );

  gb_vote_reg #(
      .W(WORDS_W)
  ) u_aw_words_left (
      .clk  (clk),
      .rst_n(rst_n),
      .next (aw_words_left_next),
      .q    (aw_words_left)
  );

  wire [ADDR_W-1:0] aw_base = ring_word(aw_ring, ring_base[0], ring_base[1], ring_base[2]);
  wire [ADDR_W-1:0] aw_size = ring_word(aw_ring, ring_size[0], ring_size[1], ring_size[2]);
  wire [ADDR_W-1:0] aw_record_end = ring_word(aw_ring, ring_iptr[0], ring_iptr[1], ring_iptr[2]);

  // A frame's payload run starts 8 bytes past the record start.
  assign chk_payload_sum = {1'b0, chk_iptr} + 33'd8;
  assign chk_payload_offset = (chk_payload_sum >= {1'b0, chk_size}) ?
      chk_payload_sum[ADDR_W-1:0] - chk_size : chk_payload_sum[ADDR_W-1:0];

  gb_dma_cut u_cut (
      .aw_offset_q(aw_offset_q),
      .aw_words_left(aw_words_left),
      .rec_is_frame(rec_is_frame),
      .rec_record_bytes(rec_record_bytes),
      .aw_base(aw_base),
      .aw_size(aw_size),
      .aw_record_end(aw_record_end),
      .aw_pick(aw_pick),
      .aw_in_range(aw_in_range),
      .aw_addr_words(aw_addr_words),
      .aw_offset_step(aw_offset_step)
  );

  assign aw_par_err = ring_bit(aw_ring, reg_ring_par_err);

  assign aw_room = (outstanding + {2'd0, aw_valid}) < OUTSTANDING_MAX[OUT_W-1:0];
  // A ring rewritten by software ends its record in flight without a halt,
  // so that no burst combines the new base or size with the old offset.
  assign aw_init = ring_bit(aw_ring, reg_ring_init);
  assign aw_want = rec_state == ST_RUN && !rec_abort_q && aw_words_left != {WORDS_W{1'b0}} &&
      !aw_valid && aw_room && !aw_par_err && !aw_init;
  assign aw_issue = aw_want && aw_in_range;
  assign aw_range_fail = aw_want && !aw_in_range;
  assign aw_abort_par = rec_state == ST_RUN && !rec_abort_q &&
      aw_words_left != {WORDS_W{1'b0}} && aw_par_err;
  assign aw_abort_init = rec_state == ST_RUN && !rec_abort_q &&
      aw_words_left != {WORDS_W{1'b0}} && aw_init;
  assign rec_abort = aw_range_fail || aw_abort_par || aw_abort_init;
  assign aw_fire = aw_valid && awready;

  always @(*) begin
    aw_offset_next = aw_offset_q;
    aw_addr_next = aw_addr_q;
    aw_words_left_next = aw_words_left;
    if (rec_start) begin
      aw_offset_next = rec_is_frame ? chk_payload_offset[ADDR_W-1:2] : chk_iptr[ADDR_W-1:2];
      aw_words_left_next = rec_record_bytes[WORDS_W+1:2];
    end else if (aw_issue) begin
      aw_addr_next = aw_addr_words;
      aw_words_left_next = aw_words_left - {{(WORDS_W - LEN_W) {1'b0}}, aw_pick};
      aw_offset_next = aw_offset_step;
    end
    if (rec_abort || state_illegal) begin
      aw_words_left_next = {WORDS_W{1'b0}};
    end
  end

  // An abandoned record ends at its newest burst: the one waiting on AW, the
  // newest still owed a response, or none, in which case it is dropped at once.
  wire abandon = (rec_abort || state_illegal) && rec_open;
  wire mark_pending = abandon && aw_valid;
  wire mark_newest = abandon && !aw_valid && rec_any_burst && outstanding != {OUT_W{1'b0}} &&
      !(b_fire && bq_newest_at_head);
  wire mark_none = abandon && !mark_pending && !mark_newest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ring <= {RING_W{1'b0}};
      aw_epoch <= 1'b0;
      aw_valid <= 1'b0;
      aw_len <= {LEN_W{1'b0}};
      aw_last <= 1'b0;
      rec_open <= 1'b0;
      rec_any_burst <= 1'b0;
      rec_abort_q <= 1'b0;
    end else begin
      if (rec_start) begin
        aw_ring <= chk_ring;
        aw_epoch <= chk_epoch;
        rec_any_burst <= 1'b0;
      end else if (aw_issue) begin
        aw_valid <= 1'b1;
        aw_len   <= aw_pick;
        aw_last  <= aw_words_left == {{(WORDS_W - LEN_W) {1'b0}}, aw_pick};
      end
      if (aw_fire) begin
        aw_valid <= 1'b0;
        rec_any_burst <= 1'b1;
      end
      if (mark_pending && !aw_fire) begin
        aw_last <= 1'b1;
      end

      if (take_frame || take_meas) begin
        rec_open <= 1'b1;
      end else if (rec_drop || rec_wait || abandon || (aw_issue &&
                   aw_words_left == {{(WORDS_W - LEN_W) {1'b0}}, aw_pick})) begin
        rec_open <= 1'b0;
      end

      if (rec_abort) begin
        rec_abort_q <= 1'b1;
      end else if (rec_settle || state_illegal) begin
        rec_abort_q <= 1'b0;
      end
    end
  end

  // burst queues and beat counts

  gb_dma_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .aw_issue(aw_issue),
      .aw_pick(aw_pick),
      .aw_fire(aw_fire),
      .aw_len(aw_len),
      .aw_ring(aw_ring),
      .aw_last(aw_last || mark_pending),
      .aw_epoch(aw_epoch),
      .aw_end(aw_record_end[ADDR_W-1:2]),
      .mark_newest(mark_newest),
      .b_fire(b_fire),
      .w_fire(w_fire),
      .outstanding(outstanding),
      .owed(owed),
      .owed_next(owed_next),
      .bq_head_ring(bq_head_ring),
      .bq_head_last(bq_head_last),
      .bq_head_epoch(bq_head_epoch),
      .bq_head_end(bq_head_end),
      .bq_newest_at_head(bq_newest_at_head),
      .len_open(len_open),
      .w_last(w_last)
  );

  // ring pointer after the record
  wire [ADDR_W-1:0] iptr_sum;

  assign iptr_sum = chk_iptr + rec_record_bytes;
  assign ring_iptr_next = (iptr_sum >= chk_size) ? iptr_sum - chk_size : iptr_sum;

  // record words and the W data
  wire fetch_quiet;
  wire fetch_done;
  wire wfifo_empty;
  wire w_valid;
  wire [DATA_W-1:0] w_data;
  wire [3:0] w_strb;
  wire evt_buf_err;

  gb_dma_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .st_run(rec_state == ST_RUN),
      .st_drain(rec_state == ST_DRAIN),
      .state_illegal(state_illegal),
      .take_frame(take_frame),
      .fsy_frame_bytes(fsy_frame_bytes),
      .rec_start(rec_start),
      .rec_abort(rec_abort),
      .rec_abort_q(rec_abort_q),
      .rec_settle(rec_settle),
      .rec_drop(rec_drop),
      .rec_wait(rec_wait),
      .rec_is_frame(rec_is_frame),
      .rec_tc(rec_tc),
      .rec_crc(rec_crc),
      .rec_words(rec_record_bytes[WORDS_W+1:2]),
      .rec_chan(rec_chan),
      .rec_slot(rec_slot),
      .rec_seq(rec_seq),
      .rec_ring(rec_ring),
      .rec_bytes(rec_bytes),
      .rec_status(rec_status_word),
      .rec_meas(rec_meas),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .len_open(len_open),
      .wready(wready),
      .owed(owed),
      .owed_next(owed_next),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .crc_bad(crc_bad),
      .evt_buf_err_q(evt_buf_err),
      .fetch_quiet(fetch_quiet),
      .fetch_done(fetch_done),
      .slot_held_q(slot_held),
      .w_valid(w_valid),
      .w_fire(w_fire),
      .wdata(w_data),
      .wstrb(w_strb),
      .wfifo_empty(wfifo_empty),
      .fill_mode_q(fill_mode)
  );

  assign rec_done = rec_state == ST_RUN && !rec_abort_q && fetch_done &&
      aw_words_left == {WORDS_W{1'b0}} && !aw_valid;
  assign rec_settle = rec_state == ST_RUN && rec_abort_q && fetch_quiet && !aw_valid;
  assign drain_done = rec_state == ST_DRAIN && owed == {OWED_W{1'b0}} &&
      outstanding == {OUT_W{1'b0}} && !aw_valid && fetch_quiet && !slot_held && wfifo_empty;

  // B responses and ring pointers
  reg illegal_q;
  wire [RING_W-1:0] b_ring;
  wire b_last;

  assign b_fire = bvalid;
  assign b_ring = bq_head_ring;
  assign b_last = bq_head_last;

  gb_dma_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ring_init(reg_ring_init),
      .reg_ring_par_err(reg_ring_par_err),
      .rec_start(rec_start),
      .rec_drop(rec_drop),
      .chk_ring(chk_ring),
      .chk_iptr_next(ring_iptr_next[ADDR_W-1:2]),
      .b_fire(b_fire),
      .b_error(bresp[1]),
      .b_ring(b_ring),
      .b_last(b_last),
      .b_epoch(bq_head_epoch),
      .b_end(bq_head_end),
      .aw_range_fail(aw_range_fail),
      .aw_ring(aw_ring),
      .state_illegal(state_illegal),
      .mark_none(mark_none),
      .rec_ring(rec_ring),
      .ring_wptr_words(ring_wptr_words),
      .ring_iptr_words(ring_iptr_words),
      .ring_seq_flat(ring_seq_flat),
      .ring_epoch_q(ring_epoch),
      .ring_halted_q(ring_halted),
      .dma_ring_range_halt(dma_ring_range_halt),
      .dma_ring_par_halt(dma_ring_par_halt),
      .dma_evt_record(dma_evt_record),
      .dma_evt_drop(dma_evt_drop),
      .dma_evt_error(dma_evt_error)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_q <= 1'b0;
    end else begin
      illegal_q <= state_illegal;
    end
  end

  // Pointers and burst addresses are word aligned, so their two low bits are dropped.
  // verilator lint_off UNUSEDSIGNAL
  wire [5:0] word_low_unused = {ring_iptr_next[1:0], aw_record_end[1:0], chk_payload_offset[1:0]};
  // verilator lint_on UNUSEDSIGNAL

  assign dma_idle = rec_state == ST_IDLE && outstanding == {OUT_W{1'b0}} && !aw_valid &&
      wfifo_empty && owed == {OWED_W{1'b0}} && !fill_mode;
  assign dma_ring_halted = ring_halted;
  assign dma_evt_buf_err = evt_buf_err;
  assign dma_illegal = illegal_q;
  assign dma_frame_ready = take_frame;
  assign dma_frame_wait = rec_wait;
  assign dma_meas_ready = take_meas;

  assign awid = 4'd0;
  assign awaddr = {aw_addr_q, 2'b00};
  assign aw_len_minus_one = aw_len - 1'b1;
  assign awlen = {4'd0, aw_len_minus_one[3:0]};
  assign awsize = AXI_SIZE_WORD;
  assign awburst = AXI_BURST_INCR;
  assign awlock = 1'b0;
  assign awcache = AXI_CACHE;
  assign awprot = AXI_PROT;
  assign awvalid = aw_valid;
  assign wdata = w_data;
  assign wstrb = w_strb;
  assign wlast = w_last;
  assign wvalid = w_valid;
  assign bready = 1'b1;

endmodule
