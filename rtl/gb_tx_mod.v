// Return-link modulator. Software fills a two-slot frame FIFO over APB, and
// one bit-serial datapath sends the ASM and then the next frame, or an idle
// frame with its own FECF when no frame waits, through the K = 7 encoder.
// Each coded symbol is spread over SF chips of the gb_tx_code Gold code, and
// the chip level goes to the carrier unit, which forms the DAC samples.
module gb_tx_mod (
    input wire clk,
    input wire rst_n,
    input wire [4:0] reg_tx_ctrl,
    input wire [14:0] reg_tx_sf,
    input wire [10:0] reg_tx_frame_len,
    // Only the G1 and G2 fields of the code words are used.
    // verilator lint_off UNUSEDSIGNAL
    input wire [31:0] reg_tx_code_taps,
    input wire [31:0] reg_tx_code_init,
    // verilator lint_on UNUSEDSIGNAL
    input wire [31:0] reg_code_fcw,
    input wire reg_tx_wr_valid,
    input wire [31:0] reg_tx_wr_data,
    output wire tx_wr_ready,
    input wire [9:0] trk_code_chip,
    input wire [31:0] trk_code_frac,
    // The epoch count and the rate offset are not needed, because the target
    // is one code period and the rate is taken from the phase.
    // verilator lint_off UNUSEDSIGNAL
    input wire [31:0] trk_code_epoch,
    input wire [31:0] loop_code_offset,
    // verilator lint_on UNUSEDSIGNAL
    input wire seq_track,
    input wire loop_code_lock,
    output wire tx_frame_boundary,
    output wire [31:0] tx_status,
    output wire tx_evt_frame,
    output wire tx_evt_idle,
    output wire tx_evt_slot_free,
    output wire tx_chip_on,
    output wire tx_chip_neg,
    output wire [9:0] tx_code_chip,
    output wire [31:0] tx_code_frac,
    output wire [31:0] tx_code_epoch,
    output wire tx_slaved,
    output wire tx_illegal
);

  // shared headers, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [31:0] ASM = 32'h1ACF_FC1D;
  localparam CRC_W = 16;
  localparam ENC_W = 6;
  localparam [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam [ENC_W:0] CONV_G1 = 7'h79;
  localparam [ENC_W:0] CONV_G2 = 7'h5B;
  localparam [7:0] IDLE_BYTE0 = 8'h40;
  localparam [7:0] IDLE_BYTE1 = 8'h3F;
  localparam [7:0] IDLE_FILL = 8'h55;
  localparam [GB_SF_W-1:0] SF_MIN = 15'd12;
  localparam [GB_SF_W-1:0] SF_MAX = 15'd30690;
  localparam [GB_FRAME_LEN_W-1:0] LEN_MIN = 11'd8;
  localparam [GB_FRAME_LEN_W-1:0] LEN_MAX = 11'd1024;
  localparam WORD_W = 8;
  localparam RAM_DEPTH = 512;
  localparam RAM_ADDR_W = 9;
  localparam BIT_W = 13;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_ASM = 2'd1;
  localparam [STATE_W-1:0] ST_BODY = 2'd2;

  // Reset and control
  reg  tx_live;
  wire tx_enable = reg_tx_ctrl[TX_CTRL_ENABLE];
  wire tx_srst = reg_tx_ctrl[TX_CTRL_SRST];
  wire tx_clear = tx_srst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_live <= 1'b0;
    else tx_live <= 1'b1;
  end

  // Active length and spreading factor, clamped
  wire [GB_FRAME_LEN_W-1:0] tx_len_active =
      (reg_tx_frame_len < LEN_MIN) ? LEN_MIN :
      (reg_tx_frame_len > LEN_MAX) ? LEN_MAX : reg_tx_frame_len;
  // the low bits of the rounded length are dropped by the word count
  // verilator lint_off UNUSEDSIGNAL
  wire [GB_FRAME_LEN_W-1:0] tx_len_round = tx_len_active + 11'd3;
  // verilator lint_on UNUSEDSIGNAL
  wire [WORD_W:0] tx_len_words = tx_len_round[GB_FRAME_LEN_W-1:2];
  wire [GB_SF_W-1:0] tx_sf_active =
      (reg_tx_sf < SF_MIN) ? SF_MIN : (reg_tx_sf > SF_MAX) ? SF_MAX : reg_tx_sf;
  wire [GB_SF_W-1:0] tx_sf_last = tx_sf_active - 15'd1;

  // Code NCO and generator
  wire tx_chip_next;
  wire tx_epoch_next;
  wire tx_code_bit;
  wire tx_steering;

  gb_tx_code u_code (
      .clk(clk),
      .rst_n(rst_n),
      .tx_clear(tx_clear),
      .reg_slave_en(reg_tx_ctrl[TX_CTRL_SLAVE_EN]),
      .reg_slave_ch(reg_tx_ctrl[TX_CTRL_SLAVE_CH]),
      .reg_code_fcw(reg_code_fcw),
      .reg_g1_taps(reg_tx_code_taps[GB_LFSR_W-1:0]),
      .reg_g2_taps(reg_tx_code_taps[CODE_G2_LSB+:GB_LFSR_W]),
      .reg_g1_init(reg_tx_code_init[GB_LFSR_W-1:0]),
      .reg_g2_init(reg_tx_code_init[CODE_G2_LSB+:GB_LFSR_W]),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .seq_track(seq_track),
      .loop_code_lock(loop_code_lock),
      .tx_chip_next(tx_chip_next),
      .tx_epoch_next(tx_epoch_next),
      .tx_code_bit(tx_code_bit),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .tx_steering(tx_steering)
  );

  // FIFO write side
  reg tx_wr_slot;
  reg [WORD_W-1:0] tx_wr_count;
  reg [1:0] tx_slot_full;
  reg [GB_FRAME_LEN_W-1:0] tx_slot_len0;
  reg [GB_FRAME_LEN_W-1:0] tx_slot_len1;
  wire tx_wr_ready_int = tx_live && !tx_clear && !tx_slot_full[tx_wr_slot];
  wire tx_wr_take = reg_tx_wr_valid && tx_wr_ready_int;
  wire [WORD_W:0] tx_wr_count_inc = {1'b0, tx_wr_count} + 9'd1;
  wire tx_wr_done = tx_wr_take && (tx_wr_count_inc >= tx_len_words);

  // Frame state
  reg [STATE_W-1:0] tx_state;
  reg tx_kind_data;
  reg tx_rd_slot;
  reg [BIT_W-1:0] tx_bit_index;
  reg [GB_SF_W-1:0] tx_chip_count;
  reg tx_sym_half;
  reg tx_sym;
  reg tx_sym_g2;
  reg [ENC_W-1:0] tx_enc;
  reg [CRC_W-1:0] tx_crc;
  reg tx_rd_pend;
  reg [WORD_W-1:0] tx_rd_word;
  wire [31:0] tx_ram_rdata;

  wire tx_state_bad = (tx_state != ST_IDLE) && (tx_state != ST_ASM) && (tx_state != ST_BODY);
  wire tx_sending = (tx_state == ST_ASM) || (tx_state == ST_BODY);
  wire tx_sym_end = tx_sending && tx_chip_next && (tx_chip_count == tx_sf_last);
  wire tx_bit_end = tx_sym_end && tx_sym_half;
  wire tx_frame_end = tx_bit_end && (tx_state == ST_ASM) && (tx_bit_index == {BIT_W{1'b0}});
  wire tx_first_start = (tx_state == ST_IDLE) && tx_enable && tx_epoch_next;
  wire tx_start = tx_first_start || (tx_frame_end && tx_enable);
  wire tx_stop = tx_frame_end && !tx_enable;
  wire tx_take = tx_start || (tx_bit_end && !tx_frame_end);

  // Slot of the next frame, after the one ending now is freed
  wire tx_free = tx_frame_end && tx_kind_data;
  wire tx_rd_slot_next = tx_free ? !tx_rd_slot : tx_rd_slot;
  wire tx_next_data = tx_slot_full[tx_rd_slot_next];

  // Length of the frame in progress
  wire [GB_FRAME_LEN_W-1:0] tx_len_cur = !tx_kind_data ? tx_len_active :
      tx_rd_slot ? tx_slot_len1 : tx_slot_len0;
  // L is at most 1,024, so the top bit of L - 1 and L - 2 is always 0.
  // verilator lint_off UNUSEDSIGNAL
  wire [GB_FRAME_LEN_W-1:0] tx_len_m1 = tx_len_cur - 11'd1;
  wire [GB_FRAME_LEN_W-1:0] tx_len_m2 = tx_len_cur - 11'd2;
  // verilator lint_on UNUSEDSIGNAL
  wire [BIT_W-1:0] tx_last_bit = {tx_len_m1[9:0], 3'b111};
  wire [BIT_W-1:0] tx_fecf_bit = {tx_len_m2[9:0], 3'b000};
  wire tx_in_fecf = (tx_bit_index >= tx_fecf_bit);

  // Next bit of the stream
  wire [9:0] tx_byte_index = tx_bit_index[BIT_W-1:3];
  wire [2:0] tx_bit_pos = ~tx_bit_index[2:0];
  reg [7:0] tx_idle_byte;
  reg tx_bit;

  always @(*) begin
    if (tx_byte_index == 10'd0) tx_idle_byte = IDLE_BYTE0;
    else if (tx_byte_index == 10'd1) tx_idle_byte = IDLE_BYTE1;
    else if (tx_byte_index < 10'd6) tx_idle_byte = 8'h00;
    else tx_idle_byte = IDLE_FILL;
  end

  always @(*) begin
    if (tx_state != ST_BODY) tx_bit = ASM[~tx_bit_index[4:0]];
    else if (tx_kind_data) tx_bit = tx_ram_rdata[{tx_bit_index[4:3], tx_bit_pos}];
    else if (tx_in_fecf) tx_bit = tx_crc[CRC_W-1];
    else tx_bit = tx_idle_byte[tx_bit_pos];
  end

  // Encoder
  wire [ENC_W:0] tx_conv_word = {tx_bit, tx_enc};
  wire tx_conv_g1 = ^(tx_conv_word & CONV_G1);
  wire tx_conv_g2 = ~^(tx_conv_word & CONV_G2);
  wire [CRC_W-1:0] tx_crc_shift = {tx_crc[CRC_W-2:0], 1'b0};
  wire [CRC_W-1:0] tx_crc_next = (tx_crc[CRC_W-1] ^ tx_bit) ? tx_crc_shift ^ CRC_POLY : tx_crc_shift;

  // Frame, symbol and bit sequencing
  reg tx_first_q;
  reg tx_evt_frame_q;
  reg tx_evt_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state <= ST_IDLE;
      tx_kind_data <= 1'b0;
      tx_rd_slot <= 1'b0;
      tx_bit_index <= {BIT_W{1'b0}};
      tx_chip_count <= {GB_SF_W{1'b0}};
      tx_sym_half <= 1'b0;
      tx_sym <= 1'b0;
      tx_sym_g2 <= 1'b0;
      tx_enc <= {ENC_W{1'b0}};
      tx_crc <= CRC_INIT;
      tx_first_q <= 1'b0;
      tx_evt_frame_q <= 1'b0;
      tx_evt_idle_q <= 1'b0;
    end else if (tx_clear) begin
      tx_state <= ST_IDLE;
      tx_kind_data <= 1'b0;
      tx_rd_slot <= 1'b0;
      tx_bit_index <= {BIT_W{1'b0}};
      tx_chip_count <= {GB_SF_W{1'b0}};
      tx_sym_half <= 1'b0;
      tx_sym <= 1'b0;
      tx_sym_g2 <= 1'b0;
      tx_enc <= {ENC_W{1'b0}};
      tx_crc <= CRC_INIT;
      tx_first_q <= 1'b0;
      tx_evt_frame_q <= 1'b0;
      tx_evt_idle_q <= 1'b0;
    end else if (tx_state_bad) begin
      tx_state <= ST_IDLE;
      tx_bit_index <= {BIT_W{1'b0}};
      tx_first_q <= 1'b0;
      tx_evt_frame_q <= 1'b0;
      tx_evt_idle_q <= 1'b0;
    end else begin
      tx_first_q <= tx_start;
      tx_evt_frame_q <= tx_frame_end && tx_kind_data;
      tx_evt_idle_q <= tx_frame_end && !tx_kind_data;
      if (tx_free) tx_rd_slot <= !tx_rd_slot;

      // chip count within the symbol
      if (tx_start || tx_sym_end) tx_chip_count <= {GB_SF_W{1'b0}};
      else if (tx_sending && tx_chip_next) tx_chip_count <= tx_chip_count + 15'd1;

      // second symbol of a bit
      if (tx_sym_end && !tx_sym_half) begin
        tx_sym <= tx_sym_g2;
        tx_sym_half <= 1'b1;
      end

      if (tx_stop) tx_state <= ST_IDLE;

      if (tx_take) begin
        tx_enc <= tx_conv_word[ENC_W:1];
        tx_sym <= tx_conv_g1;
        tx_sym_g2 <= tx_conv_g2;
        tx_sym_half <= 1'b0;
      end

      // bit position and the idle-frame CRC
      if (tx_start) begin
        tx_kind_data <= tx_next_data;
        tx_state <= ST_ASM;
        tx_bit_index <= {{(BIT_W - 1) {1'b0}}, 1'b1};
        tx_crc <= CRC_INIT;
      end else if (tx_take && (tx_state == ST_ASM)) begin
        if (tx_bit_index[4:0] == 5'd31) begin
          tx_state <= ST_BODY;
          tx_bit_index <= {BIT_W{1'b0}};
        end else begin
          tx_bit_index <= tx_bit_index + 13'd1;
        end
      end else if (tx_take) begin
        // In the FECF the bit sent is the CRC's top bit, so the same update
        // shifts the CRC out.
        if (!tx_kind_data) tx_crc <= tx_crc_next;
        if (tx_bit_index == tx_last_bit) begin
          tx_state <= ST_ASM;
          tx_bit_index <= {BIT_W{1'b0}};
        end else begin
          tx_bit_index <= tx_bit_index + 13'd1;
        end
      end
    end
  end

  // FIFO slots
  wire tx_rd_issue = tx_rd_pend && !tx_wr_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_wr_slot   <= 1'b0;
      tx_wr_count  <= {WORD_W{1'b0}};
      tx_slot_full <= 2'b00;
      tx_slot_len0 <= LEN_MAX;
      tx_slot_len1 <= LEN_MAX;
      tx_rd_pend   <= 1'b0;
      tx_rd_word   <= {WORD_W{1'b0}};
    end else if (tx_clear) begin
      tx_wr_slot   <= 1'b0;
      tx_wr_count  <= {WORD_W{1'b0}};
      tx_slot_full <= 2'b00;
      tx_slot_len0 <= LEN_MAX;
      tx_slot_len1 <= LEN_MAX;
      tx_rd_pend   <= 1'b0;
      tx_rd_word   <= {WORD_W{1'b0}};
    end else begin
      if (tx_wr_done) begin
        tx_wr_slot  <= !tx_wr_slot;
        tx_wr_count <= {WORD_W{1'b0}};
        if (tx_wr_slot) tx_slot_len1 <= tx_len_active;
        else tx_slot_len0 <= tx_len_active;
      end else if (tx_wr_take) begin
        tx_wr_count <= tx_wr_count_inc[WORD_W-1:0];
      end

      if (tx_wr_done) tx_slot_full[tx_wr_slot] <= 1'b1;
      if (tx_free) tx_slot_full[tx_rd_slot] <= 1'b0;

      // word reads
      if (tx_start && tx_next_data) begin
        tx_rd_pend <= 1'b1;
        tx_rd_word <= {WORD_W{1'b0}};
      end else if (tx_take && tx_kind_data && (tx_state == ST_BODY) &&
                   (tx_bit_index[4:0] == 5'd31) && (tx_bit_index != tx_last_bit)) begin
        tx_rd_pend <= 1'b1;
        tx_rd_word <= tx_bit_index[BIT_W-1:5] + 8'd1;
      end else if (tx_rd_issue) begin
        tx_rd_pend <= 1'b0;
      end
    end
  end

  // FIFO memory, writes first
  wire tx_ram_cs = tx_wr_take || tx_rd_issue;
  wire [RAM_ADDR_W-1:0] tx_ram_addr = tx_wr_take ? {tx_wr_slot, tx_wr_count} :
      {tx_rd_slot, tx_rd_word};

  gb_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (32),
      .ADDR_W(RAM_ADDR_W)
  ) u_fifo_ram (
      .clk(clk),
      .ram_cs(tx_ram_cs),
      .ram_we(tx_wr_take),
      .ram_addr(tx_ram_addr),
      .ram_wdata(reg_tx_wr_data),
      .ram_wmask({32{1'b1}}),
      .ram_rdata(tx_ram_rdata)
  );

  // Chip level
  wire tx_chip_live = !tx_clear && tx_sending;
  wire tx_chip_value = tx_code_bit ^ tx_sym;

  // Status and outputs
  wire [ 1:0] tx_frames = {1'b0, tx_slot_full[0]} + {1'b0, tx_slot_full[1]};
  reg  [31:0] tx_status_word;

  always @(*) begin
    tx_status_word = 32'd0;
    tx_status_word[TX_STATUS_SLAVED] = tx_slaved;
    tx_status_word[TX_STATUS_STEERING] = tx_steering;
    tx_status_word[TX_STATUS_IN_RESET] = tx_clear;
    tx_status_word[TX_STATUS_FRAMES_LSB+:TX_STATUS_FRAMES_W] = tx_frames;
    tx_status_word[TX_STATUS_IDLE_FRAME] = tx_sending && !tx_kind_data;
    tx_status_word[TX_STATUS_WORDS_LSB+:TX_STATUS_WORDS_W] = {1'b0, tx_wr_count};
  end

  assign tx_wr_ready = tx_wr_ready_int;
  assign tx_frame_boundary = (tx_state == ST_IDLE) || tx_first_q;
  assign tx_status = tx_status_word;
  assign tx_evt_frame = tx_evt_frame_q;
  assign tx_evt_idle = tx_evt_idle_q;
  assign tx_evt_slot_free = tx_evt_frame_q;
  assign tx_chip_on = tx_chip_live;
  assign tx_chip_neg = tx_chip_value;
  assign tx_illegal = tx_state_bad && !tx_clear;

endmodule
