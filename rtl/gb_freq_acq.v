// Frequency acquisition for the FLL of either channel. On a grant it squares
// the next 16,384 samples of the channel's 5.12 Msps stream into the FFT
// memory, runs one 16,384-point transform and reads every bin once to find the
// strongest. The squares share one multiplier over the 16 cycles of a sample,
// and the fraction of a bin is found by a binary search over the 32 steps on a
// second multiplier, which then also forms the weighted step for the DDC.
module gb_freq_acq #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*9-1:0] reg_fll_weight,
    input wire [NCH*8-1:0] reg_fll_lock_bound,
    input wire [NCH*3-1:0] reg_fll_peak_log2,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH-1:0] ddc_fq_valid,
    input wire [NCH*16-1:0] ddc_fq_i,
    input wire [NCH*16-1:0] ddc_fq_q,
    input wire fft_fll_grant,
    input wire [0:0] fft_grant_chan,
    input wire fft_wr_ready,
    input wire fft_done,
    // The peak search works on powers, so the transform's exponent is not needed.
    // verilator lint_off UNUSEDSIGNAL
    input wire [4:0] fft_exponent,
    // verilator lint_on UNUSEDSIGNAL
    input wire fft_rd_ready,
    input wire fft_rd_data_valid,
    input wire [31:0] fft_rd_data,
    output wire fqa_release,
    output wire fqa_wr_valid,
    output wire [13:0] fqa_wr_addr,
    output wire [31:0] fqa_wr_data,
    output wire fqa_start,
    output wire [3:0] fqa_log2n,
    output wire fqa_scale_fixed,
    output wire [13:0] fqa_sched,
    output wire fqa_rd_valid,
    output wire [13:0] fqa_rd_addr,
    output wire [NCH-1:0] fqa_dop_add_valid,
    output wire [31:0] fqa_dop_delta,
    output wire [NCH-1:0] fqa_upd_valid,
    output wire fqa_upd_in_bound,
    output wire [31:0] fqa_upd_estimate,
    output wire [NCH-1:0] fqa_abort_ack,
    output wire fqa_illegal,
    output wire [NCH-1:0] fqa_fault
);

  localparam FQ_W = 16;
  localparam WEIGHT_W = 9;
  localparam BOUND_W = 8;
  localparam PEAK_LOG2_W = 3;
  localparam ADDR_W = 14;
  localparam SQ_W = 34;
  localparam POW_W = 32;
  localparam HALF_W = POW_W / 2;
  localparam SUM_W = POW_W + 14;
  localparam CMP_W = SUM_W + 7;
  localparam BIN_W = 15;
  localparam OFFS_W = 21;
  localparam STEP_W = OFFS_W + WEIGHT_W + 1;
  localparam M_W = 6;
  localparam LSQ_W = 12;
  localparam RSQ_W = 14;
  localparam LHS_W = 44;
  localparam RHS_W = 46;
  localparam MUL_A_W = HALF_W + 1;
  localparam MUL_B_W = RSQ_W;
  localparam MUL_W = HALF_W + RSQ_W + 1;
  localparam [3:0] LOG2N = 4'd14;
  localparam [ADDR_W-1:0] LAST_POINT = 14'd16383;
  localparam signed [SQ_W-1:0] ROUND_HALF = 34'sd32768;
  localparam signed [SQ_W-1:0] SQ_MAX = 34'sd16383;
  localparam signed [SQ_W-1:0] SQ_MIN = -34'sd16384;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CAPTURE = 3'd1;
  localparam [2:0] ST_START = 3'd2;
  localparam [2:0] ST_XFORM = 3'd3;
  localparam [2:0] ST_SEARCH = 3'd4;
  localparam [2:0] ST_INTERP = 3'd5;
  localparam [2:0] ST_UPDATE = 3'd6;
  localparam [2:0] ST_REPORT = 3'd7;

  // capture steps of one sample
  localparam [2:0] CAP_IDLE = 3'd0;
  localparam [2:0] CAP_II = 3'd1;
  localparam [2:0] CAP_QQ = 3'd2;
  localparam [2:0] CAP_IQ = 3'd3;
  localparam [2:0] CAP_IM = 3'd4;

  // interpolation stages
  localparam [1:0] IT_SIDE = 2'd0;
  localparam [1:0] IT_TEST = 2'd1;
  localparam [1:0] IT_OFFSET = 2'd2;
  localparam [1:0] IT_WEIGHT = 2'd3;
  localparam [2:0] PH_LSQ = 3'd0;
  localparam [2:0] PH_RSQ = 3'd1;
  localparam [2:0] PH_LHS_LOW = 3'd2;
  localparam [2:0] PH_LHS_HIGH = 3'd3;
  localparam [2:0] PH_RHS_LOW = 3'd4;
  localparam [2:0] PH_RHS_HIGH = 3'd5;
  localparam [2:0] PH_RHS_SUM = 3'd6;
  localparam [2:0] PH_COMPARE = 3'd7;
  localparam [2:0] PH_WEIGHT_LOW = 3'd0;
  localparam [2:0] PH_WEIGHT_HIGH = 3'd1;
  localparam [2:0] PH_WEIGHT_SUM = 3'd2;
  localparam [M_W-1:0] FIRST_PROBE = 6'd32;
  localparam [M_W-1:0] J_BELOW_TOP = 6'd31;

  localparam CHAN_W = 1;

  // Per-channel reads index through this function. With one channel it folds
  // to a constant zero, which keeps synthesis from reading past the one-entry
  // vectors with a one-bit index.
  function [CHAN_W-1:0] ch_entry;
    input [CHAN_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CHAN_W{1'b0}};
    end
  endfunction

  reg [2:0] fqa_state;
  reg [CHAN_W-1:0] fqa_chan;
  reg [WEIGHT_W-1:0] fqa_weight;
  reg [BOUND_W-1:0] fqa_bound;
  reg [PEAK_LOG2_W-1:0] fqa_peak_log2;

  wire fqa_abort = seq_abort[ch_entry(fqa_chan)];
  wire fqa_state_bad;
  wire fqa_busy = (fqa_state != ST_IDLE);
  wire fqa_kill = fqa_busy && fqa_abort;
  wire fqa_stop = fqa_kill || fqa_state_bad;
  wire fqa_take = !fqa_busy && fft_fll_grant && !seq_abort[ch_entry(fft_grant_chan)];

  // capture, square, round and clamp
  reg [ADDR_W:0] cap_taken;
  reg [ADDR_W-1:0] cap_written;
  reg [2:0] cap_step;
  wire cap_in_valid = (fqa_state == ST_CAPTURE) && !fqa_state_bad && !cap_taken[ADDR_W] && ddc_fq_valid[ch_entry(
      fqa_chan
  )];
  wire signed [FQ_W-1:0] cap_i = ddc_fq_i[ch_entry(fqa_chan)*FQ_W+:FQ_W];
  wire signed [FQ_W-1:0] cap_q = ddc_fq_q[ch_entry(fqa_chan)*FQ_W+:FQ_W];

  // The three products of a sample take turns on one multiplier, I*I, Q*Q
  // and I*Q in the cycles after the sample is registered.
  reg signed [FQ_W-1:0] cap_i_s0;
  reg signed [FQ_W-1:0] cap_q_s0;
  reg signed [2*FQ_W-1:0] cap_product;
  reg signed [2*FQ_W-1:0] cap_square;
  reg cap_valid_s2;
  reg [2*FQ_W-1:0] cap_point_s2;

  wire signed [FQ_W-1:0] cap_mul_a = (cap_step == CAP_QQ) ? cap_q_s0 : cap_i_s0;
  wire signed [FQ_W-1:0] cap_mul_b = (cap_step == CAP_II) ? cap_i_s0 : cap_q_s0;

  function automatic [FQ_W-1:0] round_clamp;
    input signed [SQ_W-1:0] value;
    reg signed [SQ_W-1:0] rounded;
    begin
      rounded = (value + ROUND_HALF) >>> FQ_W;
      if (rounded > SQ_MAX) round_clamp = SQ_MAX[FQ_W-1:0];
      else if (rounded < SQ_MIN) round_clamp = SQ_MIN[FQ_W-1:0];
      else round_clamp = rounded[FQ_W-1:0];
    end
  endfunction

  // I*I - Q*Q while Q*Q is in the product register, 2*I*Q a cycle later
  wire signed [SQ_W-1:0] cap_re_full = {{2{cap_square[2*FQ_W-1]}}, cap_square} - {{2{cap_product[2*FQ_W-1]}}, cap_product};
  wire signed [SQ_W-1:0] cap_im_full = {cap_product[2*FQ_W-1], cap_product, 1'b0};

  always @(posedge clk) begin
    if (cap_in_valid) begin
      cap_i_s0 <= cap_i;
      cap_q_s0 <= cap_q;
    end
    if (cap_step != CAP_IDLE) begin
      cap_product <= cap_mul_a * cap_mul_b;
    end
    if (cap_step == CAP_QQ) begin
      cap_square <= cap_product;
    end
    if (cap_step == CAP_IQ) begin
      cap_point_s2[2*FQ_W-1:FQ_W] <= round_clamp(cap_re_full);
    end
    if (cap_step == CAP_IM) begin
      cap_point_s2[FQ_W-1:0] <= round_clamp(cap_im_full);
    end
  end

  assign fqa_wr_valid = cap_valid_s2 && !fqa_state_bad;
  assign fqa_wr_addr = cap_written;
  assign fqa_wr_data = cap_point_s2;
  assign fqa_log2n = LOG2N;
  assign fqa_scale_fixed = 1'b0;
  assign fqa_sched = {ADDR_W{1'b0}};

  // bin reads
  reg [ADDR_W:0] rd_issued;
  reg [ADDR_W:0] rd_returned;
  wire rd_issue = (fqa_state == ST_SEARCH) && !fqa_state_bad && !rd_issued[ADDR_W];

  assign fqa_rd_valid = rd_issue;
  assign fqa_rd_addr  = rd_issued[ADDR_W-1:0];

  // Power per bin. The two squares keep a multiplier each, because the
  // search reads one bin a cycle and a shared one would double its time.
  wire signed [FQ_W-1:0] bin_re = fft_rd_data[31:16];
  wire signed [FQ_W-1:0] bin_im = fft_rd_data[15:0];
  reg pow_valid_s1;
  reg [ADDR_W-1:0] pow_bin_s1;
  reg [POW_W-1:0] pow_re2_s1;
  reg [POW_W-1:0] pow_im2_s1;

  always @(posedge clk) begin
    pow_re2_s1 <= bin_re * bin_re;
    pow_im2_s1 <= bin_im * bin_im;
    pow_bin_s1 <= rd_returned[ADDR_W-1:0];
  end

  reg pow_valid_s2;
  reg [ADDR_W-1:0] pow_bin_s2;
  reg [POW_W-1:0] pow_s2;

  always @(posedge clk) begin
    pow_s2 <= pow_re2_s1 + pow_im2_s1;
    pow_bin_s2 <= pow_bin_s1;
  end

  // peak tracking
  reg [POW_W-1:0] pk_max;
  reg [ADDR_W-1:0] pk_bin;
  reg [POW_W-1:0] pk_left;
  reg [POW_W-1:0] pk_right;
  reg [POW_W-1:0] pk_prev;
  reg [POW_W-1:0] pk_first;
  reg pk_need_right;
  reg pk_final;
  reg [SUM_W-1:0] pk_sum;

  wire pk_first_bin = (pow_bin_s2 == {ADDR_W{1'b0}});
  wire pk_new = pk_first_bin || (pow_s2 > pk_max);

  // fraction search
  reg [1:0] it_stage;
  reg [2:0] it_phase;
  reg [M_W-1:0] it_probe;
  reg [M_W-1:0] it_j;
  reg it_side;
  reg [POW_W-1:0] it_near;
  reg signed [MUL_W-1:0] it_product;
  reg [LSQ_W-1:0] it_lsq;
  reg [RSQ_W-1:0] it_rsq;
  reg [LHS_W-1:0] it_lhs;
  reg [RHS_W-1:0] it_rhs;

  // The passing m always form the run 1..j, so j is found one bit at a time
  // from the top, probing m = j | probe with one probe bit per pass.
  wire [M_W-1:0] it_m = it_j | it_probe;
  wire it_pass = ({{(RHS_W - LHS_W) {1'b0}}, it_lhs} <= it_rhs);
  wire it_last_probe = it_probe[0] || (it_pass && it_probe[M_W-1]);

  // 2m - 1 and 129 - 2m for m = 1..32 fit in 6 and 7 bits.
  // verilator lint_off UNUSEDSIGNAL
  wire [M_W+1:0] it_odd = {1'b0, it_m, 1'b0} - 8'd1;
  wire [M_W+1:0] it_rest = 8'd129 - {1'b0, it_m, 1'b0};
  // verilator lint_on UNUSEDSIGNAL

  // update arithmetic
  wire signed [BIN_W-1:0] up_bin = {pk_bin[ADDR_W-1], pk_bin};
  wire signed [OFFS_W-1:0] up_offset = {up_bin, 6'd0} + (it_side ? -{{(OFFS_W - M_W) {1'b0}}, it_j} : {{(OFFS_W - M_W) {1'b0}}, it_j});
  reg signed [OFFS_W-1:0] up_offset_q;
  reg signed [STEP_W-1:0] up_product_q;

  // Shared multiplier operands. The 32-bit powers go in as 16-bit halves and
  // the offset as its low 16 bits and its signed top, so the halves are added
  // in the cycles after their products.
  wire [MUL_A_W-1:0] it_weight_a = (it_phase == PH_WEIGHT_LOW) ? {1'b0, up_offset_q[HALF_W-1:0]} :
      {{(MUL_A_W - OFFS_W + HALF_W) {up_offset_q[OFFS_W-1]}}, up_offset_q[OFFS_W-1:HALF_W]};
  wire [MUL_A_W-1:0] it_test_a = (it_phase == PH_LSQ) ? {{(MUL_A_W - M_W) {1'b0}}, it_odd[M_W-1:0]} :
      (it_phase == PH_RSQ) ? {{(MUL_A_W - M_W - 1) {1'b0}}, it_rest[M_W:0]} :
      (it_phase == PH_LHS_LOW) ? {1'b0, pk_max[HALF_W-1:0]} :
      (it_phase == PH_LHS_HIGH) ? {1'b0, pk_max[POW_W-1:HALF_W]} :
      (it_phase == PH_RHS_LOW) ? {1'b0, it_near[HALF_W-1:0]} : {1'b0, it_near[POW_W-1:HALF_W]};
  wire [MUL_B_W-1:0] it_test_b = (it_phase == PH_LSQ) ? {{(MUL_B_W - M_W) {1'b0}}, it_odd[M_W-1:0]} :
      (it_phase == PH_RSQ) ? {{(MUL_B_W - M_W - 1) {1'b0}}, it_rest[M_W:0]} :
      ((it_phase == PH_LHS_LOW) || (it_phase == PH_LHS_HIGH)) ? {{(MUL_B_W - LSQ_W) {1'b0}}, it_lsq} : it_rsq;
  wire [MUL_A_W-1:0] it_mul_a = (it_stage == IT_WEIGHT) ? it_weight_a : it_test_a;
  wire [MUL_B_W-1:0] it_mul_b = (it_stage == IT_WEIGHT) ? {{(MUL_B_W - WEIGHT_W) {1'b0}}, fqa_weight} : it_test_b;

  always @(posedge clk) begin
    it_product <= $signed(it_mul_a) * $signed({1'b0, it_mul_b});
    if (it_stage == IT_TEST) begin
      if (it_phase == PH_RSQ) it_lsq <= it_product[LSQ_W-1:0];
      if (it_phase == PH_LHS_LOW) it_rsq <= it_product[RSQ_W-1:0];
      if (it_phase == PH_LHS_HIGH)
        it_lhs <= {{(LHS_W - LSQ_W - HALF_W) {1'b0}}, it_product[LSQ_W+HALF_W-1:0]};
      if (it_phase == PH_RHS_LOW) it_lhs <= it_lhs + {it_product[LSQ_W+HALF_W-1:0], {HALF_W{1'b0}}};
      if (it_phase == PH_RHS_HIGH)
        it_rhs <= {{(RHS_W - RSQ_W - HALF_W) {1'b0}}, it_product[RSQ_W+HALF_W-1:0]};
      if (it_phase == PH_RHS_SUM) it_rhs <= it_rhs + {it_product[RSQ_W+HALF_W-1:0], {HALF_W{1'b0}}};
    end
    if (it_stage == IT_WEIGHT) begin
      if (it_phase == PH_WEIGHT_HIGH) up_product_q <= it_product[STEP_W-1:0];
      if (it_phase == PH_WEIGHT_SUM)
        up_product_q <= up_product_q + (it_product[STEP_W-1:0] <<< HALF_W);
    end
  end

  wire signed [STEP_W-1:0] up_step = (up_product_q + 31'sd1) >>> 1;
  wire [OFFS_W-1:0] up_abs = up_offset_q[OFFS_W-1] ? -up_offset_q : up_offset_q;
  wire [OFFS_W-1:0] up_limit = {{(OFFS_W - BOUND_W - 2) {1'b0}}, fqa_bound, 2'b00};

  // peak against the mean bin power
  wire [CMP_W-1:0] up_peak_scaled = {{(CMP_W - POW_W - 14) {1'b0}}, pk_max, 14'd0};
  wire [CMP_W-1:0] up_sum_scaled = {{(CMP_W - SUM_W) {1'b0}}, pk_sum} << fqa_peak_log2;

  reg [31:0] up_delta;
  reg [31:0] up_estimate;
  reg up_in_bound;
  reg up_accept;
  reg up_dop_pulse;
  reg up_upd_pulse;
  reg [NCH-1:0] up_abort_ack;

  // Every state code is legal, so we check the state against a job flag and
  // the job counters instead. A state entered by an upset would otherwise wait
  // for a capture, transform or read that never started, and keep the FFT
  // engine owned. REPORT also needs the flag that UPDATE sets, so that a flip
  // into it cannot report the results of the last job.
  reg fqa_job;
  reg fqa_updated;
  wire fqa_chan_known = ({1'b0, fqa_chan} < NCH[CHAN_W:0]);
  wire fqa_job_bad = (fqa_state != ST_IDLE) != fqa_job;
  // A captured sample is in flight from its step counter to its write, one
  // at a time, so the samples taken are the points written plus that one.
  wire cap_in_flight = (cap_step != CAP_IDLE) || cap_valid_s2;
  wire fqa_capture_bad = (fqa_state == ST_CAPTURE) &&
                         (cap_taken != {1'b0, cap_written} + {{ADDR_W{1'b0}}, cap_in_flight});
  wire fqa_xform_bad = ((fqa_state == ST_START) || (fqa_state == ST_XFORM)) &&
                       (!cap_taken[ADDR_W] || (rd_issued != {(ADDR_W + 1) {1'b0}}));
  wire fqa_search_bad = (fqa_state == ST_SEARCH) && (!cap_taken[ADDR_W] ||
                        (rd_returned[ADDR_W] && !pow_valid_s1 && !pow_valid_s2 && !pk_final));
  wire fqa_late_bad = ((fqa_state == ST_INTERP) || (fqa_state == ST_UPDATE) ||
                       (fqa_state == ST_REPORT)) && !rd_returned[ADDR_W];
  wire fqa_report_bad = (fqa_state == ST_REPORT) != fqa_updated;

  // The sequencers of the two shared multipliers rest outside their own
  // states. A probe is one bit, and j holds only bits above it, up to 32.
  wire fqa_step_bad = (cap_step > CAP_IM) || ((cap_step != CAP_IDLE) && (fqa_state != ST_CAPTURE));
  wire it_resting = (it_stage == IT_SIDE) && (it_phase == 3'd0) && (it_probe == {M_W{1'b0}});
  wire it_probe_one = (it_probe != {M_W{1'b0}}) && ((it_probe & (it_probe - 1'b1)) == {M_W{1'b0}});
  wire [M_W-1:0] it_j_room = ~(it_probe | (it_probe - 1'b1)) & J_BELOW_TOP;
  wire it_j_legal = !it_j[M_W-1] || (it_j[M_W-2:0] == {(M_W - 1) {1'b0}});
  wire it_test_bad = !it_probe_one || ((it_j & ~it_j_room) != {M_W{1'b0}});
  wire it_late_bad = (it_probe != {M_W{1'b0}}) || !it_j_legal ||
                     ((it_stage == IT_OFFSET) ? (it_phase != 3'd0) : (it_phase > PH_WEIGHT_SUM));
  wire fqa_interp_bad = ((fqa_state != ST_INTERP) || (it_stage == IT_SIDE)) ? !it_resting :
                        (it_stage == IT_TEST) ? it_test_bad : it_late_bad;
  assign fqa_state_bad = fqa_job_bad || fqa_capture_bad || fqa_xform_bad || fqa_search_bad ||
                       fqa_late_bad || fqa_report_bad || fqa_step_bad || fqa_interp_bad ||
                       !fqa_chan_known;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fqa_state <= ST_IDLE;
      fqa_job <= 1'b0;
      fqa_updated <= 1'b0;
      fqa_chan <= 1'b0;
      fqa_weight <= {WEIGHT_W{1'b0}};
      fqa_bound <= {BOUND_W{1'b0}};
      fqa_peak_log2 <= {PEAK_LOG2_W{1'b0}};
      cap_taken <= {(ADDR_W + 1) {1'b0}};
      cap_written <= {ADDR_W{1'b0}};
      cap_step <= CAP_IDLE;
      cap_valid_s2 <= 1'b0;
      rd_issued <= {(ADDR_W + 1) {1'b0}};
      rd_returned <= {(ADDR_W + 1) {1'b0}};
      pow_valid_s1 <= 1'b0;
      pow_valid_s2 <= 1'b0;
      pk_max <= {POW_W{1'b0}};
      pk_bin <= {ADDR_W{1'b0}};
      pk_left <= {POW_W{1'b0}};
      pk_right <= {POW_W{1'b0}};
      pk_prev <= {POW_W{1'b0}};
      pk_first <= {POW_W{1'b0}};
      pk_need_right <= 1'b0;
      pk_final <= 1'b0;
      pk_sum <= {SUM_W{1'b0}};
      it_stage <= IT_SIDE;
      it_phase <= 3'd0;
      it_probe <= {M_W{1'b0}};
      it_j <= {M_W{1'b0}};
      it_side <= 1'b0;
      it_near <= {POW_W{1'b0}};
      up_offset_q <= {OFFS_W{1'b0}};
      up_delta <= 32'd0;
      up_estimate <= 32'd0;
      up_in_bound <= 1'b0;
      up_accept <= 1'b0;
      up_dop_pulse <= 1'b0;
      up_upd_pulse <= 1'b0;
    end else begin
      cap_valid_s2 <= (cap_step == CAP_IM) && !fqa_stop;
      pow_valid_s1 <= fft_rd_data_valid && (fqa_state == ST_SEARCH) && !fqa_kill;
      pow_valid_s2 <= pow_valid_s1 && !fqa_kill;
      up_dop_pulse <= 1'b0;
      up_upd_pulse <= 1'b0;

      if (cap_in_valid) begin
        cap_taken <= cap_taken + 1'b1;
      end
      if (fqa_wr_valid && fft_wr_ready) begin
        cap_written <= cap_written + 1'b1;
      end
      if (rd_issue && fft_rd_ready) begin
        rd_issued <= rd_issued + 1'b1;
      end
      if (fft_rd_data_valid && (fqa_state == ST_SEARCH)) begin
        rd_returned <= rd_returned + 1'b1;
      end

      // capture sequence
      if (fqa_stop || (cap_step == CAP_IM)) begin
        cap_step <= CAP_IDLE;
      end else if (cap_in_valid) begin
        cap_step <= CAP_II;
      end else if (cap_step != CAP_IDLE) begin
        cap_step <= cap_step + 1'b1;
      end

      // peak, neighbours and wrap-around
      if (pow_valid_s2) begin
        pk_prev <= pow_s2;
        if (pk_first_bin) begin
          pk_first <= pow_s2;
          pk_sum   <= {{(SUM_W - POW_W) {1'b0}}, pow_s2};
        end else begin
          pk_sum <= pk_sum + {{(SUM_W - POW_W) {1'b0}}, pow_s2};
        end
        if (pk_new) begin
          pk_max <= pow_s2;
          pk_bin <= pow_bin_s2;
          pk_left <= pk_prev;
          pk_need_right <= 1'b1;
        end else if (pk_need_right) begin
          pk_right <= pow_s2;
          pk_need_right <= 1'b0;
        end
        pk_final <= (pow_bin_s2 == LAST_POINT);
      end else begin
        pk_final <= 1'b0;
      end

      if (fqa_stop) begin
        fqa_state <= ST_IDLE;
        fqa_job <= 1'b0;
        fqa_updated <= 1'b0;
        it_stage <= IT_SIDE;
        it_phase <= 3'd0;
        it_probe <= {M_W{1'b0}};
        if (!fqa_chan_known) fqa_chan <= 1'b0;
      end else begin
        case (fqa_state)
          ST_IDLE: begin
            if (fqa_take) begin
              fqa_state <= ST_CAPTURE;
              fqa_job <= 1'b1;
              fqa_chan <= fft_grant_chan;
              fqa_weight <= reg_fll_weight[ch_entry(fft_grant_chan)*WEIGHT_W+:WEIGHT_W];
              fqa_bound <= reg_fll_lock_bound[ch_entry(fft_grant_chan)*BOUND_W+:BOUND_W];
              fqa_peak_log2 <= reg_fll_peak_log2[ch_entry(fft_grant_chan)*PEAK_LOG2_W+:PEAK_LOG2_W];
              cap_taken <= {(ADDR_W + 1) {1'b0}};
              cap_written <= {ADDR_W{1'b0}};
              rd_issued <= {(ADDR_W + 1) {1'b0}};
              rd_returned <= {(ADDR_W + 1) {1'b0}};
            end
          end
          ST_CAPTURE: begin
            if (fqa_wr_valid && fft_wr_ready && (cap_written == LAST_POINT)) begin
              fqa_state <= ST_START;
            end
          end
          ST_START: begin
            fqa_state <= ST_XFORM;
          end
          ST_XFORM: begin
            if (fft_done) begin
              fqa_state <= ST_SEARCH;
            end
          end
          ST_SEARCH: begin
            if (pk_final) begin
              fqa_state <= ST_INTERP;
              if (pk_bin == {ADDR_W{1'b0}}) begin
                pk_left <= pk_prev;
              end
              if (pk_need_right) begin
                pk_right <= pk_first;
                pk_need_right <= 1'b0;
              end
            end
          end
          ST_INTERP: begin
            // The neighbours settle as SEARCH ends, so the side is taken in
            // the first cycle here. Equal neighbours leave j at 0.
            if (it_stage == IT_SIDE) begin
              it_side <= (pk_right < pk_left);
              it_near <= (pk_right < pk_left) ? pk_left : pk_right;
              it_j <= {M_W{1'b0}};
              if (pk_right == pk_left) begin
                it_stage <= IT_OFFSET;
              end else begin
                it_stage <= IT_TEST;
                it_probe <= FIRST_PROBE;
              end
            end

            // one probe per eight cycles
            if (it_stage == IT_TEST) begin
              it_phase <= it_phase + 1'b1;
              if (it_phase == PH_COMPARE) begin
                if (it_pass) it_j <= it_m;
                it_probe <= it_last_probe ? {M_W{1'b0}} : (it_probe >> 1);
                if (it_last_probe) it_stage <= IT_OFFSET;
              end
            end

            if (it_stage == IT_OFFSET) begin
              up_offset_q <= up_offset;
              up_accept <= (up_peak_scaled >= up_sum_scaled);
              it_stage <= IT_WEIGHT;
            end

            // weighted step
            if (it_stage == IT_WEIGHT) begin
              if (it_phase == PH_WEIGHT_SUM) begin
                it_stage  <= IT_SIDE;
                it_phase  <= 3'd0;
                fqa_state <= ST_UPDATE;
              end else begin
                it_phase <= it_phase + 1'b1;
              end
            end
          end
          ST_UPDATE: begin
            up_delta <= {{(32 - STEP_W) {up_step[STEP_W-1]}}, up_step};
            up_estimate <= {{(32 - OFFS_W - 7) {up_offset_q[OFFS_W-1]}}, up_offset_q, 7'd0};
            up_in_bound <= up_accept && (up_abs < up_limit);
            up_dop_pulse <= up_accept;
            fqa_state <= ST_REPORT;
            fqa_updated <= 1'b1;
          end
          ST_REPORT: begin
            up_upd_pulse <= 1'b1;
            fqa_state <= ST_IDLE;
            fqa_job <= 1'b0;
            fqa_updated <= 1'b0;
          end
          default: begin
            fqa_state <= ST_IDLE;
            fqa_job <= 1'b0;
            fqa_updated <= 1'b0;
          end
        endcase
      end
    end
  end

  assign fqa_start = (fqa_state == ST_START) && !fqa_state_bad;

  // outputs
  wire [NCH-1:0] fqa_chan_hot = {{(NCH - 1) {1'b0}}, 1'b1} << fqa_chan;

  assign fqa_dop_add_valid = (up_dop_pulse && !fqa_abort) ? fqa_chan_hot : {NCH{1'b0}};
  assign fqa_upd_valid = (up_upd_pulse && !fqa_abort) ? fqa_chan_hot : {NCH{1'b0}};
  assign fqa_release = up_upd_pulse && !fqa_abort;
  assign fqa_dop_delta = up_delta;
  assign fqa_upd_estimate = up_estimate;
  assign fqa_upd_in_bound = up_in_bound;

  // abort handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_abort_ack <= {NCH{1'b0}};
    end else begin
      up_abort_ack <= seq_abort;
    end
  end

  assign fqa_abort_ack = up_abort_ack;

  assign fqa_illegal = fqa_state_bad;
  assign fqa_fault = !fqa_state_bad ? {NCH{1'b0}} : fqa_chan_known ? fqa_chan_hot : {NCH{1'b1}};

endmodule
