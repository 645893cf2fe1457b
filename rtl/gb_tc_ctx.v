// One channel's telecommand context: input register, start sequence search,
// the held codeblock, derandomizer, piece bookkeeping, end causes and offers.
// The shared job reads the held bits by rotating the register and reports its
// outcome through the job_* inputs while job_sel is high.
module gb_tc_ctx #(
    parameter [0:0] CHAN = 1'b0
) (
    input wire clk,
    input wire rst_n,
    input wire reg_tc_mode,
    input wire reg_tc_tol,
    input wire reg_commit_apply,
    input wire reg_srst,
    input wire seq_abort,
    input wire seq_track,
    input wire sym_lock,
    input wire sym_valid,
    input wire sym_bit,
    input wire take,
    input wire job_sel,
    input wire job_rotate,
    input wire job_derand_step,
    input wire job_reject,
    input wire job_tail,
    input wire job_commit,
    input wire job_abandon,
    input wire job_corrected,
    input wire job_new_piece,
    input wire job_slot,
    input wire [15:0] job_crc,
    input wire [23:0] job_partial,
    input wire job_bad,
    output wire bit_ready,
    output wire bit_ends_block,
    output wire held_msb,
    output wire derand_bit,
    output wire decode,
    output wire invert,
    output wire cancel,
    output wire ctx_bad,
    output wire has_slot,
    output wire slot,
    output wire [7:0] cb_count,
    output wire [15:0] crc,
    output wire [23:0] partial,
    output wire slot_take,
    output wire piece_valid,
    output wire [10:0] piece_bytes,
    output wire [31:0] piece_status,
    output wire [15:0] piece_crc,
    output wire evt_cltu,
    output wire evt_cb_ok,
    output wire evt_cb_corr,
    output wire evt_cb_rej,
    output wire evt_abandon,
    output wire evt_empty,
    output wire abort_ack
);

  // verilator lint_off UNUSEDPARAM
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] ST_SEARCH = 2'b01;
  localparam [1:0] ST_DECODE = 2'b10;
  localparam [15:0] START_SEQ = 16'hEB90;
  localparam [5:0] SEARCH_FULL = 6'd16;
  localparam CB_W = TC_STATUS_CB_W;
  localparam PIECE_W = TC_STATUS_PIECE_W;
  localparam SEQ_W = TC_STATUS_CLTU_W;
  localparam COUNT_W = 6;
  localparam BLOCK_W = 64;
  localparam [CB_W-1:0] CB_MAX = TC_PIECE_CB_MAX;

  reg [1:0] state;
  reg [COUNT_W-1:0] count;
  reg [BLOCK_W-1:0] held;
  reg polarity;
  reg in_valid_s1;
  reg in_bit_s1;
  reg slot_held;
  reg slot_index;
  reg [CB_W-1:0] cb;
  reg [CB_W-1:0] corr;
  reg [PIECE_W-1:0] piece;
  reg [SEQ_W-1:0] seq;
  reg [15:0] crc_q;
  reg [23:0] partial_q;
  reg ack_q;

  wire in_cltu = state[1];
  wire searching = (state == ST_SEARCH);

  // upset check
  assign ctx_bad = (state != ST_SEARCH && state != ST_DECODE) ||
                   (searching && count > SEARCH_FULL) ||
                   (slot_held && searching) ||
                   (slot_held != (cb != 8'd0)) ||
                   (cb > CB_MAX) ||
                   (corr > cb);

  // end causes, highest first
  //
  // The sequencer raises seq_abort in the cycle it leaves TRACK, whether for
  // a soft reset or a loss of lock. We take the soft reset bit as the mark of
  // a reset and let a falling seq_track rank above seq_abort.
  wire upset = ctx_bad || job_bad;
  wire any_cause = reg_srst || seq_abort || upset || !seq_track || !sym_lock ||
                   reg_commit_apply || !reg_tc_mode;
  reg [2:0] cause;

  always @(*) begin
    if (reg_srst) cause = TC_END_ABORT;
    else if (upset) cause = TC_END_UPSET;
    else if (!seq_track) cause = TC_END_TRACK_LOSS;
    else if (seq_abort) cause = TC_END_ABORT;
    else if (!sym_lock) cause = TC_END_SYM_LOSS;
    else cause = TC_END_COMMIT;
  end

  wire enabled = !any_cause;
  assign cancel = any_cause;

  // start sequence compare
  wire [15:0] window = {held[14:0], in_bit_s1};
  wire [15:0] diff = window ^ START_SEQ;
  reg [4:0] distance;
  integer index;

  always @(*) begin
    distance = 5'd0;
    for (index = 0; index < 16; index = index + 1) begin
      distance = distance + {4'd0, diff[index]};
    end
  end

  wire search_long = (count >= 6'd15);
  wire hit_normal = search_long && (distance <= {4'd0, reg_tc_tol});
  wire hit_invert = search_long && !hit_normal && (distance >= 5'd16 - {4'd0, reg_tc_tol});
  wire take_search = take && searching;
  wire take_decode = take && (state == ST_DECODE);
  wire start_hit = take_search && (hit_normal || hit_invert);

  // CLTU ends
  wire end_cancel = any_cause && (in_cltu || upset);
  wire end_reject = job_sel && job_reject && !any_cause;
  wire end_now = end_cancel || end_reject;
  wire [2:0] end_cause = end_cancel ? cause : (job_tail ? TC_END_TAIL : TC_END_REJECT);
  wire commit_now = job_sel && job_commit && !any_cause;
  wire abandon_now = job_sel && job_abandon && !any_cause;
  wire full_offer = (commit_now && job_new_piece && slot_held) || (abandon_now && slot_held);

  // derandomizer, stored inverted so that the reset copies give all ones
  wire [7:0] derand_q;
  reg [7:0] derand_next;

  always @(*) begin
    derand_next = derand_q;
    if (start_hit) begin
      derand_next = 8'd0;
    end else if (job_sel && job_derand_step) begin
      derand_next = {
        derand_q[6:0],
        ~(derand_q[7] ^ derand_q[6] ^ derand_q[5] ^ derand_q[4] ^ derand_q[3] ^ derand_q[1])
      };
    end
  end

  gb_vote_reg #(
      .W(8)
  ) u_derand (
      .clk  (clk),
      .rst_n(rst_n),
      .next (derand_next),
      .q    (derand_q)
  );

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_bit_s1   <= 1'b0;
    end else if (!enabled) begin
      in_valid_s1 <= 1'b0;
    end else if (sym_valid && (!in_valid_s1 || take)) begin
      in_valid_s1 <= 1'b1;
      in_bit_s1   <= sym_bit;
    end else if (take) begin
      in_valid_s1 <= 1'b0;
    end
  end

  // context update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_SEARCH;
      count <= 6'd0;
      held <= 64'd0;
      polarity <= 1'b0;
      slot_held <= 1'b0;
      slot_index <= 1'b0;
      cb <= 8'd0;
      corr <= 8'd0;
      piece <= 4'd0;
      seq <= 4'hF;
      crc_q <= 16'hFFFF;
      partial_q <= 24'd0;
    end else if (end_now || abandon_now) begin
      state <= ST_SEARCH;
      count <= 6'd0;
      slot_held <= 1'b0;
      cb <= 8'd0;
      corr <= 8'd0;
      piece <= 4'd0;
      crc_q <= 16'hFFFF;
      partial_q <= 24'd0;
    end else if (any_cause) begin
      count <= 6'd0;
    end else if (take_search) begin
      held <= {held[62:0], in_bit_s1};
      if (start_hit) begin
        state <= ST_DECODE;
        count <= 6'd0;
        polarity <= hit_invert;
        seq <= seq + 4'd1;
      end else if (count < SEARCH_FULL) begin
        count <= count + 6'd1;
      end
    end else if (take_decode) begin
      held  <= {held[62:0], in_bit_s1 ^ polarity};
      count <= count + 6'd1;
    end else if (job_sel && job_rotate) begin
      held <= {held[62:0], held[63]};
    end else if (commit_now) begin
      crc_q <= job_crc;
      partial_q <= job_partial;
      if (job_new_piece) begin
        slot_held <= 1'b1;
        slot_index <= job_slot;
        cb <= 8'd1;
        corr <= {7'd0, job_corrected};
        if (slot_held) begin
          piece <= piece + 4'd1;
        end
      end else begin
        cb   <= cb + 8'd1;
        corr <= corr + {7'd0, job_corrected};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= seq_abort;
    end
  end

  // offer fields; the clamp only acts on counts that failed the check
  wire [7:0] cb_offer = (cb == 8'd0) ? 8'd1 : (cb > CB_MAX) ? CB_MAX : cb;
  wire [10:0] cb_wide = {3'd0, cb_offer};
  wire last = end_now;

  assign piece_valid = (end_now && slot_held) || full_offer;
  assign piece_bytes = (cb_wide << 3) - cb_wide;
  assign piece_status = {
    seq, piece, corr, 1'b1, last ? end_cause : TC_END_NONE, last, polarity, 1'b0, CHAN, cb_offer
  };
  assign piece_crc = crc_q;
  assign slot_take = commit_now && job_new_piece;

  assign evt_cltu = start_hit;
  assign evt_cb_ok = commit_now || abandon_now;
  assign evt_cb_corr = (commit_now || abandon_now) && job_corrected;
  assign evt_cb_rej = end_reject && !job_tail;
  assign evt_abandon = abandon_now;
  assign evt_empty = end_now && in_cltu && !slot_held;

  assign bit_ready = in_valid_s1 && enabled;
  assign bit_ends_block = (state == ST_DECODE) && (count == 6'd63);
  assign held_msb = held[63];
  assign derand_bit = ~derand_q[7];
  assign decode = (state == ST_DECODE);
  assign invert = (state == ST_DECODE) && polarity;
  assign has_slot = slot_held;
  assign slot = slot_index;
  assign cb_count = cb;
  assign crc = crc_q;
  assign partial = partial_q;
  assign abort_ack = ack_q;

endmodule
