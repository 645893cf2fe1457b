// End work of one codeblock, shared by the channels. A first pass over the
// held bits forms the syndrome and compares the tail sequence. An accepted
// codeblock is read again, corrected, derandomized and packed into words,
// with the syndrome formed once more so that a held bit upset in between
// rejects it. The words are written middle, last, first, and the codeblock
// joins its piece in the cycle the first word is written.
module gb_tc_job #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [0:0] start_chan,
    input wire held_msb,
    input wire derand_bit,
    input wire has_slot,
    input wire slot,
    input wire [7:0] cb_count,
    input wire [15:0] crc,
    input wire [23:0] partial,
    input wire decode,
    input wire cancel,
    input wire reg_tc_sec,
    input wire reg_tc_derand,
    input wire fsy_slot_free,
    input wire fsy_slot_next,
    input wire fsy_tc_fb_ack,
    output wire idle,
    output wire [0:0] chan,
    output wire rotate,
    output wire derand_step,
    output wire reject,
    output wire tail,
    output wire commit,
    output wire abandon,
    output wire corrected,
    output wire new_piece,
    output wire new_slot,
    output wire [15:0] crc_out,
    output wire [23:0] partial_out,
    output wire tc_fb_req,
    output wire [9:0] tc_fb_addr,
    output wire [31:0] tc_fb_wdata,
    output wire job_bad
);

  // verilator lint_off UNUSEDPARAM
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM
  `include "gb_tc_synd.vh"

  localparam [6:0] ST_IDLE = 7'b0000001;
  localparam [6:0] ST_PASS1 = 7'b0000010;
  localparam [6:0] ST_PASS2 = 7'b0000100;
  localparam [6:0] ST_MIDWR = 7'b0001000;
  localparam [6:0] ST_CHECK = 7'b0010000;
  localparam [6:0] ST_WRB = 7'b0100000;
  localparam [6:0] ST_WRA = 7'b1000000;
  localparam [63:0] TAIL_SEQ = 64'hC5C5_C5C5_C5C5_C579;
  localparam [6:0] GEN_LOW = 7'h45;
  localparam [15:0] CRC_POLY = 16'h1021;
  localparam [15:0] CRC_INIT = 16'hFFFF;
  localparam [7:0] CB_MAX = TC_PIECE_CB_MAX;
  localparam [5:0] LAST_INFO = 6'd55;
  localparam [5:0] LAST_CODE = 6'd62;
  localparam [5:0] LAST_STEP = 6'd63;

  reg [6:0] state;
  reg [0:0] chan_q;
  reg [5:0] step;
  reg [6:0] synd;
  reg [6:0] synd_first;
  reg tail_match;
  reg fresh;
  reg mid_done;
  reg slot_q;
  reg [31:0] word_a;
  reg [31:0] word_b;
  reg [15:0] crc_q;

  wire in_pass1 = (state == ST_PASS1);
  wire in_pass2 = (state == ST_PASS2);
  wire in_mid = (state == ST_MIDWR);
  wire in_check = (state == ST_CHECK);
  wire in_wrb = (state == ST_WRB);
  wire in_wra = (state == ST_WRA);

  // upset check
  wire one_hot = (state != 7'd0) && ((state & (state - 7'd1)) == 7'd0);
  assign job_bad = !one_hot || ((in_pass2 || in_mid) && step > LAST_CODE) ||
                   (state != ST_IDLE && !decode);

  // syndrome step, parity bits uncomplemented
  wire code_bit = held_msb ^ (step > LAST_INFO);
  wire [6:0] synd_next = {synd[5:0], code_bit} ^ (synd[6] ? GEN_LOW : 7'd0);

  // decision at the last step of the first pass
  wire [6:0] lookup = tc_synd_lookup(in_pass1 ? synd : synd_first);
  wire tail_exact = tail_match && (held_msb == TAIL_SEQ[0]);
  wire accept = (synd == 7'd0) || (reg_tc_sec && lookup[6]);
  wire decide = in_pass1 && (step == LAST_STEP);
  wire need_piece = !has_slot || (cb_count == CB_MAX);

  // octet placement from the piece position
  wire [9:0] cb_wide = {2'd0, cb_count};
  wire [9:0] first_octet = fresh ? 10'd0 : ((cb_wide << 3) - cb_wide);
  wire [1:0] first_lane = first_octet[1:0];
  wire [7:0] first_word = first_octet[9:2];
  wire [2:0] octet = step[5:3];
  wire [3:0] lane_sum = {2'd0, first_lane} + {1'b0, octet};
  wire in_word_a = (lane_sum < 4'd4);
  wire [4:0] bit_pos = {lane_sum[1:0], ~step[2:0]};
  wire has_mid = first_lane[1];
  wire mid_full = has_mid && (lane_sum == 4'd7) && (step[2:0] == 3'd7);

  // output bit: correction from the first syndrome, then derandomizing
  wire flip = (synd_first != 7'd0) && (lookup[5:0] == step);
  wire out_bit = held_msb ^ flip ^ (reg_tc_derand && derand_bit);
  wire info_step = in_pass2 && (step <= LAST_INFO);
  wire crc_feedback = crc_q[15] ^ out_bit;
  wire [15:0] crc_next = {crc_q[14:0], 1'b0} ^ (crc_feedback ? CRC_POLY : 16'h0000);

  // writes, withdrawn in the cycle of an end
  wire write_state = in_mid || in_wrb || in_wra;
  wire write_slot = fresh ? slot_q : slot;
  wire [7:0] word_index = in_wra ? first_word : (first_word + 8'd1 + {7'd0, mid_done});
  // The channel bit is dropped in the small build.
  // verilator lint_off UNUSEDSIGNAL
  wire [0:0] addr_chan = (NCH > 1) ? chan_q : 1'b0;
  // verilator lint_on UNUSEDSIGNAL

  assign tc_fb_req   = write_state && !cancel;
  assign tc_fb_addr  = {addr_chan, write_slot, word_index};
  assign tc_fb_wdata = in_wra ? word_a : word_b;

  // job outcomes
  wire synd_match = (synd == synd_first);
  wire check_reject = in_check && !synd_match;
  wire check_abandon = in_check && synd_match && fresh && !fsy_slot_free;

  assign reject = (decide && !accept) || check_reject;
  assign tail = decide && tail_exact;
  assign abandon = check_abandon;
  assign commit = in_wra && fsy_tc_fb_ack && !cancel;
  assign corrected = (synd_first != 7'd0);
  assign new_piece = fresh;
  assign new_slot = slot_q;
  assign crc_out = crc_q;
  // A last word that ends on lane 3 leaves no partial word.
  assign partial_out = (first_lane == 2'd1) ? 24'd0 : word_b[23:0];
  assign rotate = in_pass1 || in_pass2;
  assign derand_step = info_step;
  assign idle = (state == ST_IDLE);
  assign chan = chan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      chan_q <= 1'b0;
      step <= 6'd0;
      synd <= 7'd0;
      synd_first <= 7'd0;
      tail_match <= 1'b0;
      fresh <= 1'b0;
      mid_done <= 1'b0;
      slot_q <= 1'b0;
      word_a <= 32'd0;
      word_b <= 32'd0;
      crc_q <= CRC_INIT;
    end else if (job_bad || (state != ST_IDLE && cancel)) begin
      state <= ST_IDLE;
      step  <= 6'd0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_PASS1;
            chan_q <= start_chan;
            step <= 6'd0;
            synd <= 7'd0;
            tail_match <= 1'b1;
          end
        end

        ST_PASS1: begin
          step <= step + 6'd1;
          tail_match <= tail_match && (held_msb == TAIL_SEQ[6'd63-step]);
          if (step <= LAST_CODE) begin
            synd <= synd_next;
          end
          if (decide) begin
            step <= 6'd0;
            if (accept) begin
              state <= ST_PASS2;
              synd <= 7'd0;
              synd_first <= synd;
              fresh <= need_piece;
              mid_done <= 1'b0;
              word_a <= need_piece ? 32'd0 : {8'd0, partial};
              word_b <= 32'd0;
              crc_q <= need_piece ? CRC_INIT : crc;
            end else begin
              state <= ST_IDLE;
            end
          end
        end

        ST_PASS2: begin
          synd <= synd_next;
          if (info_step) begin
            crc_q <= crc_next;
            if (in_word_a) begin
              word_a[bit_pos] <= out_bit;
            end else begin
              word_b[bit_pos] <= out_bit;
            end
          end
          if (step == LAST_CODE) begin
            state <= ST_CHECK;
            step  <= 6'd0;
          end else begin
            step <= step + 6'd1;
            if (mid_full) begin
              state <= ST_MIDWR;
            end
          end
        end

        ST_MIDWR: begin
          if (fsy_tc_fb_ack) begin
            state <= ST_PASS2;
            mid_done <= 1'b1;
            word_b <= 32'd0;
          end
        end

        ST_CHECK: begin
          if (!synd_match || (fresh && !fsy_slot_free)) begin
            state <= ST_IDLE;
          end else begin
            state <= ST_WRB;
            if (fresh) begin
              slot_q <= fsy_slot_next;
            end
          end
        end

        ST_WRB: begin
          if (fsy_tc_fb_ack) begin
            state <= ST_WRA;
          end
        end

        ST_WRA: begin
          if (fsy_tc_fb_ack) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
