// Shared frame sync and AOS check. Decoded bits of either channel arrive at
// most one per cycle and update that channel's context in one cycle, which
// covers the marker search and flywheel, polarity, CRC and header. Frame bytes
// are packed into words and written to the channel's frame buffer slot, and
// a frame is offered to the DMA once its checks are done. The telecommand
// decoder shares the slots, their offers and the frame buffer port.
module gb_frame_sync #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] reg_commit_apply,
    input wire [NCH*11-1:0] reg_frame_len,
    input wire [NCH*3-1:0] reg_search_tol,
    input wire [NCH*3-1:0] reg_check_tol,
    input wire [NCH*4-1:0] reg_flywheel,
    input wire [NCH*2-1:0] reg_aos_tfvn,
    input wire [NCH*8-1:0] reg_aos_scid,
    input wire [NCH-1:0] reg_aos_check_en,
    input wire [NCH-1:0] reg_deliver_failed,
    input wire [NCH-1:0] sym_resync,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH-1:0] seq_track,
    input wire vit_bit_valid,
    input wire [0:0] vit_bit_chan,
    input wire vit_bit,
    output wire fsy_bit_ready,
    output wire [NCH-1:0] fsy_slot_free,
    output wire [NCH-1:0] fsy_slot_next,
    input wire [NCH-1:0] tc_slot_take,
    input wire tc_fb_req,
    input wire [9:0] tc_fb_addr,
    input wire [31:0] tc_fb_wdata,
    output wire fsy_tc_fb_ack,
    input wire [NCH-1:0] tc_piece_valid,
    input wire [NCH-1:0] tc_piece_slot,
    input wire [NCH*11-1:0] tc_piece_bytes,
    input wire [NCH*32-1:0] tc_piece_status,
    input wire [NCH*16-1:0] tc_piece_crc,
    output wire fsy_frame_valid,
    output wire [0:0] fsy_frame_chan,
    output wire fsy_frame_slot,
    output wire [10:0] fsy_frame_bytes,
    output wire [31:0] fsy_frame_status,
    output wire [15:0] fsy_frame_crc,
    output wire fsy_frame_tc,
    input wire dma_frame_ready,
    input wire dma_frame_wait,
    input wire dma_frame_done,
    input wire [0:0] dma_frame_done_chan,
    input wire dma_frame_done_slot,
    input wire dma_fb_req,
    input wire [9:0] dma_fb_addr,
    output wire fsy_fb_ack,
    output wire fsy_fb_rvalid,
    output wire [31:0] fsy_fb_rdata,
    output wire [NCH-1:0] fsy_lock,
    output wire [NCH-1:0] fsy_polarity,
    output wire [NCH-1:0] fsy_evt_frame_ok,
    output wire [NCH-1:0] fsy_evt_crc_fail,
    output wire [NCH-1:0] fsy_evt_hdr_fail,
    output wire [NCH-1:0] fsy_evt_drop_slot,
    output wire [NCH-1:0] fsy_evt_drop_lock,
    output wire [NCH-1:0] fsy_evt_drop_fail,
    output wire [NCH-1:0] fsy_abort_ack,
    output wire fsy_illegal,
    output wire [NCH-1:0] fsy_fault
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [31:0] ASM = 32'h1ACF_FC1D;
  localparam [15:0] CRC_POLY = 16'h1021;
  localparam [15:0] CRC_INIT = 16'hFFFF;
  localparam LEN_W = GB_FRAME_LEN_W;
  localparam [LEN_W-1:0] LEN_MIN = 11'd8;
  localparam [LEN_W-1:0] LEN_MAX = 11'd1024;
  localparam BIT_W = 13;
  localparam ERR_W = 6;
  localparam ASM_ERR_W = 4;
  localparam MISS_W = 4;
  localparam FILL_W = 6;
  localparam TOL_W = 3;
  localparam FB_DEPTH = NCH * 512;
  localparam FB_ADDR_W = (NCH > 1) ? 10 : 9;

  localparam CHAN_W = 1;

  // Per-channel reads index through this function. With one channel it folds
  // to a constant zero, which keeps synthesis from reading past the one-entry
  // arrays with a one-bit index.
  function [CHAN_W-1:0] ch_entry;
    input [CHAN_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CHAN_W{1'b0}};
    end
  endfunction

  localparam [1:0] ST_SEARCH = 2'd0;
  localparam [1:0] ST_VERIFY = 2'd1;
  localparam [1:0] ST_LOCK = 2'd2;

  integer chan;

  // input stage
  reg in_valid_s1;
  reg [0:0] in_chan_s1;
  reg in_bit_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_chan_s1  <= 1'b0;
      in_bit_s1   <= 1'b0;
    end else begin
      in_valid_s1 <= vit_bit_valid;
      in_chan_s1  <= vit_bit_chan;
      in_bit_s1   <= vit_bit;
    end
  end

  // per-channel contexts
  reg [1:0] ctx_state[0:NCH-1];
  reg ctx_in_frame[0:NCH-1];
  reg [FILL_W-1:0] ctx_fill[0:NCH-1];
  reg [31:0] ctx_shift[0:NCH-1];
  reg [BIT_W-1:0] ctx_bit[0:NCH-1];
  reg [LEN_W-1:0] ctx_len[0:NCH-1];
  reg ctx_polarity[0:NCH-1];
  reg [MISS_W-1:0] ctx_miss[0:NCH-1];
  reg [ASM_ERR_W-1:0] ctx_asm_err[0:NCH-1];
  reg ctx_missed[0:NCH-1];
  reg [15:0] ctx_crc[0:NCH-1];
  reg [31:0] ctx_word[0:NCH-1];
  reg [15:0] ctx_id[0:NCH-1];
  reg [15:0] ctx_count[0:NCH-1];
  reg ctx_has_slot[0:NCH-1];
  reg ctx_slot[0:NCH-1];

  wire [NCH-1:0] fsy_restart;
  wire [NCH-1:0] fsy_ctx_bad;

  // A context found illegal restarts its channel as a loss of lock does.
  assign fsy_restart = reg_commit_apply | sym_resync | seq_abort | ~seq_track | fsy_ctx_bad;

  // Legal-value check of each context. Besides the state code, the fill,
  // the frame length and the bit count have ranges that the update keeps,
  // and a frame is only open outside the marker search.
  genvar check_g;
  generate
    for (check_g = 0; check_g < NCH; check_g = check_g + 1) begin : g_check
      wire [LEN_W+2:0] bit_end = {ctx_len[check_g], 3'b000};
      wire state_bad = (ctx_state[check_g] == 2'd3);
      wire fill_bad = (ctx_fill[check_g] > 6'd32);
      wire len_bad = (ctx_len[check_g] < LEN_MIN) || (ctx_len[check_g] > LEN_MAX);
      wire frame_bad = ctx_in_frame[check_g] &&
                       ((ctx_state[check_g] == ST_SEARCH) || ({1'b0, ctx_bit[check_g]} >= bit_end));
      wire marker_bad = !ctx_in_frame[check_g] && (ctx_state[check_g] != ST_SEARCH) &&
                        (ctx_bit[check_g][BIT_W-1:5] != {(BIT_W - 5) {1'b0}});
      assign fsy_ctx_bad[check_g] = state_bad || fill_bad || len_bad || frame_bad || marker_bad;
    end
  endgenerate

  function [ERR_W-1:0] popcount32;
    input [31:0] value;
    integer bit_index;
    begin
      popcount32 = {ERR_W{1'b0}};
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        popcount32 = popcount32 + {{(ERR_W - 1) {1'b0}}, value[bit_index]};
      end
    end
  endfunction

  // shared bit update
  wire [0:0] cur;
  wire cur_active;
  wire [1:0] cur_state;
  wire [31:0] cur_shift_next;
  wire [ERR_W-1:0] cur_err_zero;
  wire [ERR_W-1:0] cur_err_one;
  wire [ERR_W-1:0] cur_err_held;
  wire [TOL_W-1:0] cur_search_tol;
  wire [TOL_W-1:0] cur_check_tol;
  wire [MISS_W-1:0] cur_flywheel;
  wire [LEN_W-1:0] cur_len_reg;
  wire [LEN_W-1:0] cur_len_clamped;
  wire cur_frame_bit;
  wire [LEN_W+2:0] cur_bit_last;
  wire cur_frame_last;
  wire cur_marker_last;
  wire [9:0] cur_byte;
  wire [2:0] cur_bit_in_byte;
  wire [4:0] cur_word_pos;
  wire cur_crc_feedback;
  wire [15:0] cur_crc_next;
  wire [31:0] cur_word_next;
  wire cur_word_done;
  wire cur_hdr_ok;
  wire cur_crc_ok;
  wire cur_slot_free;
  wire cur_fill_slot;

  assign cur = in_chan_s1;
  assign cur_active = in_valid_s1 && !fsy_restart[ch_entry(cur)];
  assign cur_state = ctx_state[ch_entry(cur)];
  assign cur_shift_next = {ctx_shift[ch_entry(cur)][30:0], in_bit_s1};
  assign cur_err_zero = popcount32(cur_shift_next ^ ASM);
  assign cur_err_one = 6'd32 - cur_err_zero;
  assign cur_err_held = ctx_polarity[ch_entry(cur)] ? cur_err_one : cur_err_zero;
  assign cur_search_tol = reg_search_tol[ch_entry(cur)*TOL_W+:TOL_W];
  assign cur_check_tol = reg_check_tol[ch_entry(cur)*TOL_W+:TOL_W];
  assign cur_flywheel = reg_flywheel[ch_entry(cur)*MISS_W+:MISS_W];
  assign cur_len_reg = reg_frame_len[ch_entry(cur)*LEN_W+:LEN_W];
  assign cur_len_clamped = (cur_len_reg < LEN_MIN) ? LEN_MIN :
      (cur_len_reg > LEN_MAX) ? LEN_MAX : cur_len_reg;

  assign cur_frame_bit = in_bit_s1 ^ ctx_polarity[ch_entry(cur)];
  assign cur_bit_last = {ctx_len[ch_entry(cur)], 3'b000} - 1'b1;
  assign cur_frame_last = ctx_in_frame[ch_entry(
      cur
  )] && ({1'b0, ctx_bit[ch_entry(
      cur
  )]} == cur_bit_last);
  assign cur_marker_last = !ctx_in_frame[ch_entry(cur)] && (ctx_bit[ch_entry(cur)][4:0] == 5'd31);
  assign cur_byte = ctx_bit[ch_entry(cur)][BIT_W-1:3];
  assign cur_bit_in_byte = ctx_bit[ch_entry(cur)][2:0];
  assign cur_word_pos = {ctx_bit[ch_entry(cur)][4:3], 3'd7 - cur_bit_in_byte};
  assign cur_crc_feedback = ctx_crc[ch_entry(cur)][15] ^ cur_frame_bit;
  assign cur_crc_next = {ctx_crc[ch_entry(
      cur
  )][14:0], 1'b0} ^ (cur_crc_feedback ? CRC_POLY : 16'h0000);
  assign cur_word_done = (ctx_bit[ch_entry(cur)][4:0] == 5'd31) || cur_frame_last;
  assign cur_crc_ok = (cur_crc_next == 16'h0000);
  assign cur_hdr_ok = !reg_aos_check_en[ch_entry(
      cur
  )] || ((ctx_id[ch_entry(
      cur
  )][15:14] == reg_aos_tfvn[ch_entry(
      cur
  )*2+:2]) && (ctx_id[ch_entry(
      cur
  )][13:6] == reg_aos_scid[ch_entry(
      cur
  )*8+:8]));
  assign cur_fill_slot = fsy_slot_next[ch_entry(cur)];
  assign cur_slot_free = fsy_slot_free[ch_entry(cur)];

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < 32; lane_g = lane_g + 1) begin : g_word
      assign cur_word_next[lane_g] = (cur_word_pos == lane_g) ? cur_frame_bit : ctx_word[ch_entry(
          cur
      )][lane_g];
    end
  endgenerate

  // marker decisions
  reg dec_start;
  reg dec_hit_polarity;
  reg [ERR_W-1:0] dec_err;
  reg dec_missed;
  reg [1:0] dec_state;
  reg dec_to_search;
  reg [MISS_W-1:0] dec_miss;

  always @(*) begin
    dec_start = 1'b0;
    dec_hit_polarity = ctx_polarity[ch_entry(cur)];
    dec_err = cur_err_held;
    dec_missed = 1'b0;
    dec_state = cur_state;
    dec_to_search = 1'b0;
    dec_miss = ctx_miss[ch_entry(cur)];
    if (cur_state == ST_SEARCH) begin
      if (ctx_fill[ch_entry(cur)] >= 6'd31) begin
        if (cur_err_zero <= {3'd0, cur_search_tol}) begin
          dec_start = 1'b1;
          dec_hit_polarity = 1'b0;
          dec_err = cur_err_zero;
          dec_state = ST_VERIFY;
        end else if (cur_err_one <= {3'd0, cur_search_tol}) begin
          dec_start = 1'b1;
          dec_hit_polarity = 1'b1;
          dec_err = cur_err_one;
          dec_state = ST_VERIFY;
        end
      end
    end else if (cur_marker_last) begin
      if (cur_err_held <= {3'd0, cur_check_tol}) begin
        dec_start = 1'b1;
        dec_state = ST_LOCK;
        dec_miss  = {MISS_W{1'b0}};
      end else if (cur_state == ST_LOCK && ctx_miss[ch_entry(cur)] < cur_flywheel) begin
        dec_start  = 1'b1;
        dec_missed = 1'b1;
        dec_miss   = ctx_miss[ch_entry(cur)] + 1'b1;
      end else begin
        dec_state = ST_SEARCH;
        dec_to_search = 1'b1;
      end
    end
  end

  // frame end
  wire end_frame;
  wire end_pass;
  wire end_keep;
  wire end_drop_slot;
  wire end_drop_fail;
  wire [31:0] end_status;
  wire word_write;

  assign end_frame = cur_active && cur_state != ST_SEARCH && cur_frame_last;
  assign end_pass = cur_crc_ok && cur_hdr_ok;
  assign end_drop_slot = end_frame && !ctx_has_slot[ch_entry(cur)];
  assign end_drop_fail = end_frame && ctx_has_slot[ch_entry(
      cur
  )] && !end_pass && !reg_deliver_failed[ch_entry(
      cur
  )];
  assign end_keep = end_frame && ctx_has_slot[ch_entry(cur)] && !end_drop_fail;
  assign end_status = {
    ctx_count[ch_entry(cur)],
    ctx_id[ch_entry(cur)][5:0],
    1'b0,
    cur,
    ctx_asm_err[ch_entry(cur)],
    ctx_missed[ch_entry(cur)],
    ctx_polarity[ch_entry(cur)],
    cur_hdr_ok,
    cur_crc_ok
  };
  assign word_write = cur_active && cur_state != ST_SEARCH && ctx_in_frame[ch_entry(
      cur
  )] && ctx_has_slot[ch_entry(
      cur
  )] && cur_word_done;

  // context update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        ctx_state[chan] <= ST_SEARCH;
        ctx_in_frame[chan] <= 1'b0;
        ctx_fill[chan] <= {FILL_W{1'b0}};
        ctx_shift[chan] <= 32'd0;
        ctx_bit[chan] <= {BIT_W{1'b0}};
        ctx_len[chan] <= LEN_MIN;
        ctx_polarity[chan] <= 1'b0;
        ctx_miss[chan] <= {MISS_W{1'b0}};
        ctx_asm_err[chan] <= {ASM_ERR_W{1'b0}};
        ctx_missed[chan] <= 1'b0;
        ctx_crc[chan] <= CRC_INIT;
        ctx_word[chan] <= 32'd0;
        ctx_id[chan] <= 16'd0;
        ctx_count[chan] <= 16'd0;
        ctx_has_slot[chan] <= 1'b0;
        ctx_slot[chan] <= 1'b0;
      end
    end else begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        if (fsy_restart[chan]) begin
          ctx_state[chan] <= ST_SEARCH;
          ctx_in_frame[chan] <= 1'b0;
          ctx_fill[chan] <= {FILL_W{1'b0}};
          ctx_shift[chan] <= 32'd0;
          ctx_bit[chan] <= {BIT_W{1'b0}};
          ctx_len[chan] <= LEN_MIN;
          ctx_miss[chan] <= {MISS_W{1'b0}};
          ctx_has_slot[chan] <= 1'b0;
        end else if (cur_active && cur == chan[0:0]) begin
          ctx_shift[chan] <= cur_shift_next;
          if (ctx_fill[chan] != 6'd32) begin
            ctx_fill[chan] <= ctx_fill[chan] + 1'b1;
          end
          if (cur_state != ST_SEARCH && ctx_in_frame[chan]) begin
            ctx_crc[chan]  <= cur_crc_next;
            ctx_word[chan] <= cur_word_done ? 32'd0 : cur_word_next;
            if (cur_byte < 10'd2) begin
              ctx_id[chan] <= {ctx_id[chan][14:0], cur_frame_bit};
            end
            if (cur_byte == 10'd3 || cur_byte == 10'd4) begin
              ctx_count[chan] <= {ctx_count[chan][14:0], cur_frame_bit};
            end
            if (cur_frame_last) begin
              ctx_in_frame[chan] <= 1'b0;
              ctx_bit[chan] <= {BIT_W{1'b0}};
              ctx_has_slot[chan] <= 1'b0;
            end else begin
              ctx_bit[chan] <= ctx_bit[chan] + 1'b1;
            end
          end else if (cur_state != ST_SEARCH) begin
            ctx_bit[chan] <= ctx_bit[chan] + 1'b1;
          end
          ctx_state[chan] <= dec_state;
          ctx_miss[chan]  <= dec_miss;
          if (dec_to_search) begin
            ctx_fill[chan] <= {FILL_W{1'b0}};
          end
          if (dec_start) begin
            ctx_in_frame[chan] <= 1'b1;
            ctx_bit[chan] <= {BIT_W{1'b0}};
            ctx_len[chan] <= cur_len_clamped;
            ctx_polarity[chan] <= dec_hit_polarity;
            ctx_asm_err[chan] <= (dec_err > 6'd15) ? 4'd15 : dec_err[ASM_ERR_W-1:0];
            ctx_missed[chan] <= dec_missed;
            ctx_crc[chan] <= CRC_INIT;
            ctx_word[chan] <= 32'd0;
            ctx_has_slot[chan] <= cur_slot_free;
            ctx_slot[chan] <= cur_fill_slot;
          end
        end
      end
    end
  end

  // events
  reg [NCH-1:0] evt_frame_ok;
  reg [NCH-1:0] evt_crc_fail;
  reg [NCH-1:0] evt_hdr_fail;
  reg [NCH-1:0] evt_drop_slot;
  reg [NCH-1:0] evt_drop_lock;
  reg [NCH-1:0] evt_drop_fail;
  reg [NCH-1:0] abort_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_frame_ok <= {NCH{1'b0}};
      evt_crc_fail <= {NCH{1'b0}};
      evt_hdr_fail <= {NCH{1'b0}};
      evt_drop_slot <= {NCH{1'b0}};
      evt_drop_lock <= {NCH{1'b0}};
      evt_drop_fail <= {NCH{1'b0}};
      abort_ack <= {NCH{1'b0}};
    end else begin
      abort_ack <= seq_abort;
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        evt_frame_ok[chan] <= end_frame && cur == chan[0:0] && end_pass;
        evt_crc_fail[chan] <= end_frame && cur == chan[0:0] && !cur_crc_ok;
        evt_hdr_fail[chan] <= end_frame && cur == chan[0:0] && cur_crc_ok && !cur_hdr_ok;
        evt_drop_slot[chan] <= end_drop_slot && cur == chan[0:0];
        evt_drop_fail[chan] <= end_drop_fail && cur == chan[0:0];
        evt_drop_lock[chan] <= fsy_restart[chan] && ctx_state[chan] != ST_SEARCH && ctx_in_frame[chan];
      end
    end
  end

  // slots and offers
  reg [NCH-1:0] slot_claim;
  reg [NCH-1:0] slot_release;
  reg [NCH-1:0] slot_keep;
  reg [NCH-1:0] slot_of_ctx;

  always @(*) begin
    for (chan = 0; chan < NCH; chan = chan + 1) begin
      slot_of_ctx[chan] = ctx_slot[chan];
      slot_claim[chan] = cur_active && cur == chan[0:0] && dec_start && cur_slot_free;
      slot_release[chan] = (fsy_restart[chan] && ctx_state[chan] != ST_SEARCH &&
          ctx_in_frame[chan] && ctx_has_slot[chan]) || (end_drop_fail && cur == chan[0:0]);
      slot_keep[chan] = end_keep && cur == chan[0:0];
    end
  end

  gb_fsy_slots #(
      .NCH(NCH)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .fsy_claim(slot_claim),
      .fsy_release(slot_release),
      .fsy_keep(slot_keep),
      .fsy_slot(slot_of_ctx),
      .fsy_keep_bytes(ctx_len[ch_entry(cur)]),
      .fsy_keep_status(end_status),
      .tc_slot_take(tc_slot_take),
      .tc_piece_valid(tc_piece_valid),
      .tc_piece_slot(tc_piece_slot),
      .tc_piece_bytes(tc_piece_bytes),
      .tc_piece_status(tc_piece_status),
      .tc_piece_crc(tc_piece_crc),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(dma_frame_wait),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .fsy_slot_free(fsy_slot_free),
      .fsy_slot_next(fsy_slot_next),
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(fsy_frame_crc),
      .fsy_frame_tc(fsy_frame_tc)
  );

  // frame buffer port: frame sync writes, then decoder writes, then DMA reads
  reg wr_valid;
  reg [FB_ADDR_W-1:0] wr_addr;
  reg [31:0] wr_data;
  reg read_s1;
  wire tc_write;
  wire dma_read;
  wire [FB_ADDR_W-1:0] fb_addr;
  wire [31:0] fb_wdata;
  // The channel bit of these addresses is dropped in the small build.
  // verilator lint_off UNUSEDSIGNAL
  wire [9:0] wr_addr_full;
  wire [9:0] tc_addr_used;
  wire [9:0] dma_addr_used;
  // verilator lint_on UNUSEDSIGNAL

  assign wr_addr_full = {cur, ctx_slot[ch_entry(cur)], ctx_bit[ch_entry(cur)][BIT_W-1:5]};
  assign tc_addr_used = tc_fb_addr;
  assign dma_addr_used = dma_fb_addr;
  assign tc_write = tc_fb_req && !wr_valid;
  assign dma_read = dma_fb_req && !wr_valid && !tc_fb_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_addr  <= {FB_ADDR_W{1'b0}};
      wr_data  <= 32'd0;
      read_s1  <= 1'b0;
    end else begin
      wr_valid <= word_write;
      if (word_write) begin
        wr_addr <= wr_addr_full[FB_ADDR_W-1:0];
        wr_data <= cur_word_next;
      end
      read_s1 <= dma_read;
    end
  end

  assign fb_addr = wr_valid ? wr_addr :
      tc_fb_req ? tc_addr_used[FB_ADDR_W-1:0] : dma_addr_used[FB_ADDR_W-1:0];
  assign fb_wdata = wr_valid ? wr_data : tc_fb_wdata;

  gb_ram_sp #(
      .DEPTH (FB_DEPTH),
      .WIDTH (32),
      .ADDR_W(FB_ADDR_W)
  ) u_frame_buffer (
      .clk(clk),
      .ram_cs(wr_valid || tc_fb_req || dma_fb_req),
      .ram_we(wr_valid || tc_fb_req),
      .ram_addr(fb_addr),
      .ram_wdata(fb_wdata),
      .ram_wmask(32'hFFFF_FFFF),
      .ram_rdata(fsy_fb_rdata)
  );

  assign fsy_fb_ack = dma_read;
  assign fsy_tc_fb_ack = tc_write;
  assign fsy_fb_rvalid = read_s1;
  assign fsy_bit_ready = 1'b1;

  genvar chan_g;
  generate
    for (chan_g = 0; chan_g < NCH; chan_g = chan_g + 1) begin : g_status
      assign fsy_lock[chan_g] = (ctx_state[chan_g] == ST_LOCK);
      assign fsy_polarity[chan_g] = ctx_polarity[chan_g];
    end
  endgenerate

  assign fsy_evt_frame_ok = evt_frame_ok;
  assign fsy_evt_crc_fail = evt_crc_fail;
  assign fsy_evt_hdr_fail = evt_hdr_fail;
  assign fsy_evt_drop_slot = evt_drop_slot;
  assign fsy_evt_drop_lock = evt_drop_lock;
  assign fsy_evt_drop_fail = evt_drop_fail;
  assign fsy_abort_ack = abort_ack;
  assign fsy_illegal = |fsy_ctx_bad;
  assign fsy_fault = fsy_ctx_bad;

endmodule
