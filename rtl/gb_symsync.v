// Symbol synchronizer for one channel. Symbol edges are found by histograms
// of sign changes between slot sums of the despread prompt, first over the
// whole symbol and then inside ever narrower windows around the winning slot.
// The despread chips are dumped on the edge, and each symbol is quantized to
// 3 bits against a running mean of the symbol magnitude. In TRACK without frame
// lock the edge is dropped and searched again after a set number of frames.
module gb_symsync #(
    parameter HIST_LOG2 = 6
) (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire reg_commit_apply,
    input wire [14:0] reg_sf,
    input wire [2:0] reg_sym_passes,
    input wire [2:0] seq_state,
    input wire loop_carr_lock,
    input wire [10:0] reg_frame_len,
    input wire [3:0] reg_resync,
    input wire fsy_lock,
    input wire trk_desp_valid,
    input wire [4:0] trk_desp_i,
    input wire [4:0] trk_desp_q,
    output wire sym_boundary,
    output wire sym_valid,
    output wire [2:0] sym_soft,
    output wire sym_lock,
    output wire sym_resync
);

  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam SF_W = GB_SF_W;
  localparam DESP_W = GB_DESP_W;
  localparam SOFT_W = GB_SOFT_W;
  localparam SUM_W = 22;
  localparam MEAN_W = 24;
  localparam MEAN_SHIFT = 4;
  localparam MAG_W = MEAN_W - MEAN_SHIFT;
  localparam SLOT_SUM_W = 17;
  localparam SLOTS = 16;
  localparam SLOT_IDX_W = 4;
  localparam SLOT_LEN_W = SF_W - SLOT_IDX_W + 1;
  localparam EXTRA_W = 3;
  localparam [EXTRA_W-1:0] EXTRA_MAX = 3'd4;
  localparam PASS_W = HIST_LOG2 + 4;
  localparam HIST_W = PASS_W + 1;
  localparam MIN_WIN_LOG2 = HIST_LOG2 - 3;
  localparam DECIDE_W = 3;
  localparam [DECIDE_W-1:0] DECIDE_IDLE = 3'd0;
  localparam [DECIDE_W-1:0] DECIDE_SCAN = 3'd1;
  localparam [DECIDE_W-1:0] DECIDE_WRAP = 3'd2;
  localparam [DECIDE_W-1:0] DECIDE_BASE = 3'd3;
  localparam [DECIDE_W-1:0] DECIDE_APPLY = 3'd4;
  localparam SCALED_W = SUM_W + 3;
  localparam [SF_W-1:0] SF_MIN = 15'd12;
  localparam [SF_W-1:0] SF_MAX = 15'd30690;
  localparam LEN_W = GB_FRAME_LEN_W;
  localparam [LEN_W-1:0] LEN_MIN = 11'd8;
  localparam [LEN_W-1:0] LEN_MAX = 11'd1024;
  localparam RESYNC_W = 4;
  localparam PERIOD_W = LEN_W + 4;
  localparam [PERIOD_W-1:0] MARKER_SYMBOLS = 64;

  // Clamp the SF, because at 0 there would be no boundary, and a commit in
  // TRACK waits for one, even the commit that repairs the SF.
  wire [SF_W-1:0] sf = (reg_sf < SF_MIN) ? SF_MIN : (reg_sf > SF_MAX) ? SF_MAX : reg_sf;
  wire [SF_W-1:0] sf_last = sf - 1'b1;

  // Hold a restart until the first one has loaded the window from the SF.
  reg fresh_q;
  wire restart = fresh_q | reg_srst | reg_commit_apply | ~((seq_state == GB_SEQ_PULL_IN) | (seq_state == GB_SEQ_TRACK));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= 1'b1;
    else fresh_q <= 1'b0;
  end
  wire chip = trk_desp_valid & ~restart;
  wire signed [DESP_W-1:0] desp = trk_desp_i;

  // Hold the edge search in PULL_IN until the carrier locks, because the data
  // can sit on the Q arm until then and a histogram of I noise passes the H/8
  // test. Boundaries keep coming meanwhile, since the loop dumps on them.
  wire search_hold = (seq_state == GB_SEQ_PULL_IN) & ~loop_carr_lock;

  // The recovery drops the edge as the hold does, for one cycle.
  reg resync_q;
  wire search_drop = search_hold | resync_q;

  // chip position and edge
  reg [SF_W-1:0] pos_q;
  reg [SF_W-1:0] edge_last_q;
  reg lock_q;
  // An upset of the SF without a restart can leave the position or the edge
  // past the new end of the symbol. Both are then held to it, so boundaries
  // keep coming.
  wire pos_wrap = (pos_q >= sf_last);
  wire at_boundary = (pos_q == ((edge_last_q < sf) ? edge_last_q : sf_last));

  // symbol integrate and dump
  reg signed [SUM_W-1:0] sym_sum_q;
  reg clean_q;
  reg bnd_s1;
  reg clean_s1;
  reg signed [SUM_W-1:0] dump_s1;
  wire signed [SUM_W-1:0] sym_sum_next = sym_sum_q + {{(SUM_W - DESP_W) {desp[DESP_W-1]}}, desp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= {SF_W{1'b0}};
      sym_sum_q <= {SUM_W{1'b0}};
      clean_q <= 1'b0;
      bnd_s1 <= 1'b0;
      clean_s1 <= 1'b0;
      dump_s1 <= {SUM_W{1'b0}};
    end else if (restart) begin
      pos_q <= {SF_W{1'b0}};
      sym_sum_q <= {SUM_W{1'b0}};
      clean_q <= 1'b0;
      bnd_s1 <= 1'b0;
      clean_s1 <= 1'b0;
    end else begin
      bnd_s1 <= 1'b0;
      if (chip) begin
        pos_q <= pos_wrap ? {SF_W{1'b0}} : pos_q + 1'b1;
        if (at_boundary) begin
          bnd_s1 <= 1'b1;
          clean_s1 <= clean_q;
          dump_s1 <= sym_sum_next;
          clean_q <= lock_q;
          sym_sum_q <= {SUM_W{1'b0}};
        end else begin
          sym_sum_q <= sym_sum_next;
        end
      end
      if (search_drop) clean_q <= 1'b0;
    end
  end

  // Soft symbol against the mean magnitude. The mean decays in the cycle of
  // the soft symbol and takes |D| in the next, from dump_s1, which holds D
  // until the next boundary.
  reg [MEAN_W-1:0] mean_q;
  reg valid_s2;
  reg [SOFT_W-1:0] soft_s2;
  reg mean_add_s2;
  wire [MAG_W-1:0] mag = mean_q[MEAN_W-1:MEAN_SHIFT];
  wire signed [SCALED_W-1:0] mag1 = {{(SCALED_W - MAG_W) {1'b0}}, mag};
  wire signed [SCALED_W-1:0] mag2 = mag1 <<< 1;
  wire signed [SCALED_W-1:0] mag3 = mag1 + mag2;
  wire signed [SCALED_W-1:0] four_u = -({{(SCALED_W - SUM_W) {dump_s1[SUM_W-1]}}, dump_s1} <<< 2);
  wire dump_neg = dump_s1[SUM_W-1];
  wire [SUM_W-1:0] dump_ones = dump_s1 ^ {SUM_W{dump_neg}};
  wire [MEAN_W-1:0] mean_decay = mean_q - {{MEAN_SHIFT{1'b0}}, mag};
  wire [MEAN_W-1:0] mean_grow = mean_q + {{(MEAN_W - SUM_W) {1'b0}}, dump_ones} + {{(MEAN_W - 1) {1'b0}}, dump_neg};
  wire [SOFT_W-1:0] soft_level = {2'b00, four_u >= -mag3} + {2'b00, four_u >= -mag2} + {2'b00, four_u >= -mag1} + {2'b00, four_u >= 0} + {2'b00, four_u >= mag1} + {2'b00, four_u >= mag2} + {2'b00, four_u >= mag3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_q <= {MEAN_W{1'b0}};
      valid_s2 <= 1'b0;
      soft_s2 <= {SOFT_W{1'b0}};
      mean_add_s2 <= 1'b0;
    end else if (restart) begin
      mean_q <= {MEAN_W{1'b0}};
      valid_s2 <= 1'b0;
      mean_add_s2 <= 1'b0;
    end else begin
      valid_s2 <= bnd_s1 & clean_s1;
      mean_add_s2 <= bnd_s1;
      if (bnd_s1) begin
        soft_s2 <= soft_level;
        mean_q  <= mean_decay;
      end
      if (mean_add_s2) mean_q <= mean_grow;
    end
  end

  // edge search window
  reg [SF_W-1:0] base_q;
  reg [SF_W-1:0] span_q;
  reg level0_q;
  wire [SLOT_LEN_W-1:0] span_quot = {1'b0, span_q[SF_W-1:SLOT_IDX_W]};
  wire [SLOT_IDX_W-1:0] span_rem = span_q[SLOT_IDX_W-1:0];
  wire span_short = (span_q[SF_W-1:SLOT_IDX_W] == 0);
  wire span_final = span_short | (span_q == SLOTS);
  wire [SLOT_IDX_W-1:0] last_slot = span_short ? span_rem - 1'b1 : {SLOT_IDX_W{1'b1}};

  // passes of the level, more at the final level
  wire [EXTRA_W-1:0] extra_set = (reg_sym_passes > EXTRA_MAX) ? EXTRA_MAX : reg_sym_passes;
  wire [EXTRA_W-1:0] extra = span_final ? extra_set : {EXTRA_W{1'b0}};
  wire [PASS_W-1:0] pass_last = {PASS_W{1'b1}} >> (EXTRA_MAX - extra);

  // pass through the window
  reg in_pass_q;
  reg [SLOT_IDX_W-1:0] slot_q;
  reg [SLOT_LEN_W-1:0] slot_left_q;
  reg signed [SLOT_SUM_W-1:0] slot_sum_q;
  reg prev_sign_q;
  reg prev_ok_q;
  reg searching_q;
  reg slot_end_s1;
  reg slot_diff_s1;
  reg [SLOT_IDX_W-1:0] slot_s1;
  reg pass_end_s1;
  reg [PASS_W-1:0] pass_count_q;
  reg [HIST_W*SLOTS-1:0] hist_q;
  reg [DECIDE_W-1:0] decide_q;

  wire decide_idle = (decide_q == DECIDE_IDLE);
  wire pass_start = ~in_pass_q & (pos_q == base_q);
  wire in_window = in_pass_q | pass_start;
  wire level_done = pass_end_s1 & (pass_count_q >= pass_last);
  // The decision only turns busy in the cycle after level_done, so a chip in
  // the level_done cycle is kept out here. It would otherwise open a pass
  // that the next level then takes over.
  wire search_chip = chip & searching_q & in_window & decide_idle & ~level_done;
  wire [SLOT_IDX_W-1:0] slot_cur = pass_start ? {SLOT_IDX_W{1'b0}} : slot_q;
  wire [SLOT_LEN_W-1:0] first_len = span_quot + {{(SLOT_LEN_W - 1) {1'b0}}, (span_rem != 0)};
  wire [SLOT_LEN_W-1:0] left_cur = pass_start ? first_len : slot_left_q;
  wire signed [SLOT_SUM_W-1:0] slot_acc = (pass_start ? {SLOT_SUM_W{1'b0}} : slot_sum_q) + {{(SLOT_SUM_W - DESP_W) {desp[DESP_W-1]}}, desp};
  wire slot_ends = (left_cur == 1);
  wire slot_sign = slot_acc[SLOT_SUM_W-1];
  wire compare_ok = (slot_cur != 0) | (level0_q & prev_ok_q);
  wire [SLOT_IDX_W-1:0] slot_after = slot_cur + 1'b1;
  wire [SLOT_LEN_W-1:0] next_len = span_quot + {{(SLOT_LEN_W - 1) {1'b0}}, (slot_after < span_rem)};
  wire pass_ends = slot_ends & (slot_cur == last_slot);

  // Decision. The scan shifts the histogram down one bin a cycle, so it is
  // empty when the scan ends. scan_sum_q holds b + o(k) of the scanned slot,
  // summed from the slot lengths, and after the scan the next base e - w.
  reg [SLOT_IDX_W-1:0] scan_slot_q;
  reg [SF_W:0] scan_sum_q;
  reg [HIST_W-1:0] win_count_q;
  reg [SF_W:0] win_edge_q;
  wire [HIST_W-1:0] scan_count = hist_q[0+:HIST_W];
  wire [SLOT_LEN_W-1:0] scan_len = span_quot + {{(SLOT_LEN_W - 1) {1'b0}}, (scan_slot_q < span_rem)};
  wire [SF_W:0] edge_wrap = win_edge_q - {1'b0, sf};
  wire [SF_W-1:0] win_width = {{(SF_W - SLOT_LEN_W) {1'b0}}, first_len};
  wire [HIST_W-1:0] win_high = win_count_q >> (MIN_WIN_LOG2 + extra);
  wire win_found = (win_high != 0);
  wire [SF_W-1:0] win_edge = win_edge_q[SF_W-1:0];
  wire [SF_W-1:0] edge_new_last = (win_edge == 0) ? sf_last : win_edge - 1'b1;
  wire [SF_W-1:0] base_new = scan_sum_q[SF_W] ? scan_sum_q[SF_W-1:0] + sf : scan_sum_q[SF_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_last_q <= {SF_W{1'b0}};
      lock_q <= 1'b0;
      base_q <= {SF_W{1'b0}};
      span_q <= {SF_W{1'b0}};
      level0_q <= 1'b1;
      searching_q <= 1'b0;
      in_pass_q <= 1'b0;
      slot_q <= {SLOT_IDX_W{1'b0}};
      slot_left_q <= {SLOT_LEN_W{1'b0}};
      slot_sum_q <= {SLOT_SUM_W{1'b0}};
      prev_sign_q <= 1'b0;
      prev_ok_q <= 1'b0;
      slot_end_s1 <= 1'b0;
      slot_diff_s1 <= 1'b0;
      slot_s1 <= {SLOT_IDX_W{1'b0}};
      pass_end_s1 <= 1'b0;
      pass_count_q <= {PASS_W{1'b0}};
      hist_q <= {HIST_W * SLOTS{1'b0}};
      decide_q <= DECIDE_IDLE;
      scan_slot_q <= {SLOT_IDX_W{1'b0}};
      scan_sum_q <= {(SF_W + 1) {1'b0}};
      win_count_q <= {HIST_W{1'b0}};
      win_edge_q <= {(SF_W + 1) {1'b0}};
    end else if (restart | search_drop) begin
      edge_last_q <= sf_last;
      lock_q <= 1'b0;
      base_q <= {SF_W{1'b0}};
      span_q <= sf;
      level0_q <= 1'b1;
      searching_q <= 1'b1;
      in_pass_q <= 1'b0;
      prev_ok_q <= 1'b0;
      slot_end_s1 <= 1'b0;
      pass_end_s1 <= 1'b0;
      pass_count_q <= {PASS_W{1'b0}};
      hist_q <= {HIST_W * SLOTS{1'b0}};
      decide_q <= DECIDE_IDLE;
    end else begin
      // stage 0, slot sums
      slot_end_s1 <= 1'b0;
      pass_end_s1 <= 1'b0;
      if (search_chip) begin
        slot_end_s1 <= slot_ends;
        slot_diff_s1 <= compare_ok & (slot_sign != prev_sign_q);
        slot_s1 <= slot_cur;
        pass_end_s1 <= pass_ends;
        if (slot_ends) begin
          prev_sign_q <= slot_sign;
          prev_ok_q <= ~pass_ends | level0_q;
          slot_sum_q <= {SLOT_SUM_W{1'b0}};
          slot_q <= slot_after;
          slot_left_q <= next_len;
          in_pass_q <= ~pass_ends;
        end else begin
          slot_sum_q <= slot_acc;
          slot_q <= slot_cur;
          slot_left_q <= left_cur - 1'b1;
          in_pass_q <= 1'b1;
        end
      end

      // stage 1, histogram
      if (slot_end_s1 && slot_diff_s1)
        hist_q[slot_s1*HIST_W+:HIST_W] <= hist_q[slot_s1*HIST_W+:HIST_W] + 1'b1;
      if (pass_end_s1) pass_count_q <= level_done ? {PASS_W{1'b0}} : pass_count_q + 1'b1;

      // level decision, lowest slot on a tie
      case (decide_q)
        DECIDE_IDLE: begin
          if (level_done) begin
            decide_q <= DECIDE_SCAN;
            scan_slot_q <= {SLOT_IDX_W{1'b0}};
            scan_sum_q <= {1'b0, base_q};
            win_count_q <= {HIST_W{1'b0}};
            win_edge_q <= {1'b0, base_q};
          end
        end
        DECIDE_SCAN: begin
          if (scan_count > win_count_q) begin
            win_count_q <= scan_count;
            win_edge_q  <= scan_sum_q;
          end
          hist_q <= hist_q >> HIST_W;
          scan_sum_q <= scan_sum_q + {{(SF_W + 1 - SLOT_LEN_W) {1'b0}}, scan_len};
          scan_slot_q <= scan_slot_q + 1'b1;
          if (scan_slot_q == {SLOT_IDX_W{1'b1}}) decide_q <= DECIDE_WRAP;
        end
        DECIDE_WRAP: begin
          if (!edge_wrap[SF_W]) win_edge_q <= edge_wrap;
          decide_q <= DECIDE_BASE;
        end
        DECIDE_BASE: begin
          scan_sum_q <= win_edge_q - {1'b0, win_width};
          decide_q   <= DECIDE_APPLY;
        end
        DECIDE_APPLY: begin
          prev_ok_q <= 1'b0;
          decide_q  <= DECIDE_IDLE;
          if (win_found) begin
            edge_last_q <= edge_new_last;
            level0_q <= 1'b0;
            if (span_final) begin
              lock_q <= 1'b1;
              searching_q <= 1'b0;
            end else begin
              span_q <= {win_width[SF_W-2:0], 1'b0};
              base_q <= base_new;
            end
          end
        end
        default: decide_q <= DECIDE_IDLE;
      endcase
    end
  end

  // recovery count
  // A period is the frame and its marker, 16 coded symbols a byte.
  wire [LEN_W-1:0] frame_len = (reg_frame_len < LEN_MIN) ? LEN_MIN :
      (reg_frame_len > LEN_MAX) ? LEN_MAX : reg_frame_len;
  wire [PERIOD_W-1:0] period_last = {frame_len, 4'b0000} + MARKER_SYMBOLS - 1'b1;
  wire [RESYNC_W-1:0] resync_last = reg_resync - 1'b1;
  reg [PERIOD_W-1:0] period_symbols_q;
  reg [RESYNC_W-1:0] periods_q;
  wire seq_track = (seq_state == GB_SEQ_TRACK);
  wire count_run = seq_track & lock_q & ~fsy_lock & (reg_resync != 0) & ~restart & ~resync_q;
  wire period_end = (period_symbols_q >= period_last);
  wire resync_due = count_run & valid_s2 & period_end & (periods_q >= resync_last);

  // An upset of the frame word can leave a count past its limit, so the
  // limits are tested as at or past.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_symbols_q <= {PERIOD_W{1'b0}};
      periods_q <= {RESYNC_W{1'b0}};
      resync_q <= 1'b0;
    end else begin
      resync_q <= resync_due;
      if (!count_run || resync_due) begin
        period_symbols_q <= {PERIOD_W{1'b0}};
        periods_q <= {RESYNC_W{1'b0}};
      end else if (valid_s2) begin
        if (period_end) begin
          period_symbols_q <= {PERIOD_W{1'b0}};
          periods_q <= periods_q + 1'b1;
        end else begin
          period_symbols_q <= period_symbols_q + 1'b1;
        end
      end
    end
  end

  // the Q arm carries no data
  wire unused_q = ^trk_desp_q;

  assign sym_boundary = bnd_s1;
  assign sym_valid = valid_s2;
  assign sym_soft = soft_s2;
  assign sym_lock = lock_q;
  assign sym_resync = resync_q;

endmodule
