// Interval arithmetic of the loop engine: the scaling-power average, the
// error scaling by that power and by the dump length, and the two lock tests.
// The engine steps it through one interval end at a time, and every result
// is registered so that no step holds more than one wide add or shift.
module gb_loop_err (
    input wire clk,
    input wire rst_n,
    input wire [4:0] step,
    input wire job_end,
    input wire signed [41:0] job_se,
    input wire signed [41:0] job_sl,
    input wire signed [41:0] job_sp,
    input wire signed [41:0] job_sn,
    input wire signed [41:0] job_sc,
    input wire signed [41:0] job_sx,
    input wire signed [41:0] job_power,
    input wire job_power_ok,
    input wire job_marked,
    input wire [4:0] err_shift,
    input wire [2:0] power_avg,
    input wire [3:0] code_th,
    input wire [3:0] carr_th,
    input wire fll_on,
    input wire [14:0] sf,
    input wire [9:0] dump_len,
    output wire signed [41:0] power_next,
    output reg signed [15:0] e_code_q,
    output reg signed [15:0] e_pll_q,
    output reg signed [15:0] e_fll_q,
    output reg [3:0] fll_boost_q,
    output reg code_good_q,
    output reg carr_good_q
);

  localparam OP_W = 16;
  localparam SUM_W = 42;
  localparam WIDE_W = 64;
  localparam TEST_W = SUM_W + 6;
  localparam LEN_W = 6;
  localparam SHIFT_W = 7;
  localparam BITS_W = 4;
  localparam [SHIFT_W-1:0] NORM_BITS = 7'd23;
  localparam [SHIFT_W-1:0] CODE_NORM_BITS = 7'd22;
  localparam [BITS_W-1:0] REF_BITS = 4'd10;

  localparam [4:0] STEP_DIFF = 5'd8;
  localparam [4:0] STEP_DUMP_END = 5'd12;
  localparam [4:0] STEP_ERR = 5'd13;
  localparam [4:0] STEP_TEST = 5'd14;

  function signed [OP_W-1:0] sat16;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > 64'sd32767) sat16 = 16'sh7FFF;
      else if (value < -64'sd32768) sat16 = 16'sh8000;
      else sat16 = value[OP_W-1:0];
    end
  endfunction

  // threshold times a sum, by shift and add
  function signed [TEST_W-1:0] scale4;
    input [3:0] factor;
    input signed [TEST_W-1:0] value;
    begin
      scale4 = (factor[0] ? value : {TEST_W{1'b0}}) + (factor[1] ? value <<< 1 : {TEST_W{1'b0}}) + (factor[2] ? value <<< 2 : {TEST_W{1'b0}}) + (factor[3] ? value <<< 3 : {TEST_W{1'b0}});
    end
  endfunction

  reg signed [SUM_W:0] power_diff_q;
  reg [SHIFT_W-1:0] norm_shift_q;
  reg [SHIFT_W-1:0] code_shift_q;
  reg [SHIFT_W-1:0] fll_shift_q;
  reg signed [TEST_W-1:0] code_lhs_q;
  reg signed [TEST_W-1:0] code_rhs_q;
  reg signed [TEST_W-1:0] carr_lhs_q;
  reg signed [TEST_W-1:0] carr_rhs_q;

  // scaling power average
  wire signed [SUM_W:0] power_step = power_diff_q >>> power_avg;
  wire signed [SUM_W:0] power_sum = {job_power[SUM_W-1], job_power} + power_step;
  assign power_next = job_power_ok ? power_sum[SUM_W-1:0] : job_sp;

  // We scale the errors by the averaged prompt power, so one set of gains
  // holds for every dump length and signal level. The shifts are taken one
  // step early to keep the leading-one encoders off the error path. An
  // interval with half dumps holds about half the early and late power of
  // whole dumps, so its code error takes the carrier's shift, one bit finer.
  reg [LEN_W-1:0] power_len;
  reg [BITS_W-1:0] sf_len;
  reg [BITS_W-1:0] dump_bits;
  integer k;
  always @(*) begin
    power_len = {LEN_W{1'b0}};
    for (k = 0; k < SUM_W - 1; k = k + 1) if (job_power[k]) power_len = k[LEN_W-1:0] + 1'b1;
    sf_len = {BITS_W{1'b0}};
    for (k = 0; k < 15; k = k + 1) if (sf[k]) sf_len = k[BITS_W-1:0] + 1'b1;
    dump_bits = {BITS_W{1'b0}};
    for (k = 0; k < 10; k = k + 1) if (dump_len[k]) dump_bits = k[BITS_W-1:0] + 1'b1;
  end
  wire [SHIFT_W-1:0] norm_sum = {1'b0, power_len} + {2'b00, err_shift};
  wire [SHIFT_W-1:0] norm_shift = (norm_sum > NORM_BITS) ? norm_sum - NORM_BITS : {SHIFT_W{1'b0}};
  wire [SHIFT_W-1:0] code_shift = (norm_sum > CODE_NORM_BITS) ? norm_sum - CODE_NORM_BITS : {SHIFT_W{1'b0}};

  // dump length against 1,023 chips for the FLL term
  wire [BITS_W-1:0] len_bits = ((dump_len != 10'd0) && (dump_bits < sf_len)) ? dump_bits : sf_len;
  wire [BITS_W-1:0] fll_cut = (len_bits > REF_BITS) ? len_bits - REF_BITS : {BITS_W{1'b0}};
  wire [BITS_W-1:0] fll_boost = (len_bits < REF_BITS) ? REF_BITS - len_bits : {BITS_W{1'b0}};

  // errors
  wire signed [SUM_W-1:0] code_diff = job_se - job_sl;
  wire signed [WIDE_W-1:0] code_err_wide = $signed(
      {{(WIDE_W - SUM_W) {code_diff[SUM_W-1]}}, code_diff}
  ) >>> code_shift_q;
  wire signed [WIDE_W-1:0] pll_err_wide = $signed(
      {{(WIDE_W - SUM_W) {job_sc[SUM_W-1]}}, job_sc}
  ) >>> norm_shift_q;
  wire signed [WIDE_W-1:0] fll_err_wide = $signed(
      {{(WIDE_W - SUM_W) {job_sx[SUM_W-1]}}, job_sx}
  ) >>> fll_shift_q;

  // lock tests
  wire signed [TEST_W-1:0] sp_test = {{(TEST_W - SUM_W) {job_sp[SUM_W-1]}}, job_sp};
  wire signed [TEST_W-1:0] sn_test = {{(TEST_W - SUM_W) {job_sn[SUM_W-1]}}, job_sn};
  wire signed [TEST_W-1:0] el_test = {{(TEST_W - SUM_W) {job_se[SUM_W-1]}}, job_se} + {{(TEST_W - SUM_W) {job_sl[SUM_W-1]}}, job_sl};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_diff_q <= {(SUM_W + 1) {1'b0}};
      norm_shift_q <= {SHIFT_W{1'b0}};
      code_shift_q <= {SHIFT_W{1'b0}};
      fll_shift_q <= {SHIFT_W{1'b0}};
      fll_boost_q <= {BITS_W{1'b0}};
      e_code_q <= {OP_W{1'b0}};
      e_pll_q <= {OP_W{1'b0}};
      e_fll_q <= {OP_W{1'b0}};
      code_lhs_q <= {TEST_W{1'b0}};
      code_rhs_q <= {TEST_W{1'b0}};
      carr_lhs_q <= {TEST_W{1'b0}};
      carr_rhs_q <= {TEST_W{1'b0}};
      code_good_q <= 1'b0;
      carr_good_q <= 1'b0;
    end else if (job_end) begin
      case (step)
        STEP_DIFF: power_diff_q <= {job_sp[SUM_W-1], job_sp} - {job_power[SUM_W-1], job_power};
        STEP_DUMP_END: begin
          norm_shift_q <= norm_shift;
          code_shift_q <= job_marked ? norm_shift : code_shift;
          fll_shift_q <= norm_shift + {{(SHIFT_W - BITS_W) {1'b0}}, fll_cut};
          fll_boost_q <= fll_boost;
        end
        STEP_ERR: begin
          e_code_q <= sat16(code_err_wide);
          e_pll_q <= sat16(pll_err_wide);
          e_fll_q <= fll_on ? sat16(fll_err_wide) : {OP_W{1'b0}};
          code_lhs_q <= sp_test <<< 3;
          code_rhs_q <= scale4(code_th, el_test);
          carr_lhs_q <= sn_test <<< 4;
          carr_rhs_q <= scale4(carr_th, sp_test);
        end
        STEP_TEST: begin
          code_good_q <= (code_lhs_q >= code_rhs_q);
          carr_good_q <= (carr_lhs_q >= carr_rhs_q);
        end
        default: ;
      endcase
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = power_sum[SUM_W];
  // verilator lint_on UNUSEDSIGNAL

endmodule
