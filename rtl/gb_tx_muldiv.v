// Serial engine of the return-link carrier. One job divides sign*M*D + K by
// one divisor and sign*M*S by another, both floored, one operand bit a cycle.
// We first split M = A*N + B and K = Kq*N + Kr by restoring division, then
// walk the two's complement operand from its top bit, keeping the quotient
// and a remainder in 0 .. N-1, and add K on the way out. The job counter of
// the carrier unit steps the schedule, and the results are valid in its load
// cycle.
module gb_tx_muldiv #(
    parameter PHASE_W = 32,
    parameter WORD_W  = 32,
    parameter SUM_W   = 40,
    parameter RATIO_W = 12,
    parameter COUNT_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire job_start,
    input wire [COUNT_W-1:0] job_count,
    input wire [WORD_W-1:0] job_word_in,
    input wire [SUM_W-1:0] job_sum_in,
    input wire [RATIO_W-1:0] job_word_m,
    input wire [RATIO_W-1:0] job_word_n,
    input wire [RATIO_W-1:0] job_word_k,
    input wire job_word_neg,
    input wire [RATIO_W-1:0] job_sum_m,
    input wire [RATIO_W-1:0] job_sum_n,
    input wire job_sum_neg,
    output wire [WORD_W-1:0] job_word,
    output wire [SUM_W-1:0] job_sum,
    output wire [PHASE_W-1:0] job_quot,
    output wire [RATIO_W-1:0] job_rem,
    output wire [PHASE_W-1:0] job_repay_quot,
    output wire [RATIO_W-1:0] job_repay_rem
);

  // Schedule, in values of the job counter
  localparam SPLIT_FIRST = 1;
  localparam SPLIT_LAST = RATIO_W;
  localparam SUM_FIRST = SPLIT_LAST + 1;
  localparam DIGIT_LAST = SPLIT_LAST + SUM_W;
  localparam WORD_FIRST = DIGIT_LAST - WORD_W + 1;

  localparam TRIAL_W = RATIO_W + 2;
  localparam T_W = RATIO_W + 3;

  // Restoring division step: shift in the next dividend bit and subtract
  // the divisor where it fits. The quotient bits enter from the right.
  function [2*RATIO_W-1:0] split_step;
    input [RATIO_W-1:0] rem;
    input [RATIO_W-1:0] quo;
    input [RATIO_W-1:0] divisor;
    reg [TRIAL_W-1:0] shifted;
    reg [TRIAL_W-1:0] trial;
    begin
      shifted = {1'b0, rem, quo[RATIO_W-1]};
      trial   = shifted - {2'b00, divisor};
      if (trial[TRIAL_W-1]) split_step = {shifted[RATIO_W-1:0], quo[RATIO_W-2:0], 1'b0};
      else split_step = {trial[RATIO_W-1:0], quo[RATIO_W-2:0], 1'b1};
    end
  endfunction

  // One operand bit. With V = quot*N + rem, this forms 2V + w*M*x, where the
  // weight w is -1 for the sign bit and for a negative ratio, and +1
  // otherwise. The new remainder 2*rem + w*B*x lies in -(N-1) .. 3N-3, so
  // one of four quotient digits -1 .. 2 brings it back to 0 .. N-1.
  function [PHASE_W+RATIO_W-1:0] digit_step;
    input [PHASE_W-1:0] quot;
    input [RATIO_W-1:0] rem;
    input x;
    input minus;
    input [RATIO_W-1:0] mult;
    input [RATIO_W-1:0] mod;
    input [RATIO_W-1:0] divisor;
    reg signed [T_W-1:0] t;
    reg signed [T_W-1:0] t_less1;
    reg signed [T_W-1:0] t_less2;
    reg signed [T_W-1:0] mod_term;
    reg signed [T_W-1:0] div_term;
    reg [PHASE_W-1:0] mult_term;
    reg [PHASE_W-1:0] digit;
    reg [RATIO_W-1:0] rem_next;
    begin
      mod_term = x ? $signed({3'b000, mod}) : {T_W{1'b0}};
      div_term = $signed({3'b000, divisor});
      t = $signed({2'b00, rem, 1'b0}) + (minus ? -mod_term : mod_term);
      t_less1 = t - div_term;
      t_less2 = t - (div_term <<< 1);
      mult_term = x ? {{(PHASE_W - RATIO_W) {1'b0}}, mult} : {PHASE_W{1'b0}};
      if (minus) mult_term = -mult_term;
      if (t < 0) begin
        digit = {PHASE_W{1'b1}};
        rem_next = t[RATIO_W-1:0] + divisor;
      end else if (t_less1 < 0) begin
        digit = {PHASE_W{1'b0}};
        rem_next = t[RATIO_W-1:0];
      end else if (t_less2 < 0) begin
        digit = {{(PHASE_W - 1) {1'b0}}, 1'b1};
        rem_next = t_less1[RATIO_W-1:0];
      end else begin
        digit = {{(PHASE_W - 2) {1'b0}}, 2'b10};
        rem_next = t_less2[RATIO_W-1:0];
      end
      digit_step = {(quot << 1) + mult_term + digit, rem_next};
    end
  endfunction

  // Operands, rotated once round while their bits are used
  reg [WORD_W-1:0] md_word;
  reg [SUM_W-1:0] md_sum;
  reg [RATIO_W-1:0] md_word_n;
  reg [RATIO_W-1:0] md_sum_n;
  reg md_word_neg;
  reg md_sum_neg;

  // M_d, K and M_s split by their divisors
  reg [RATIO_W-1:0] md_word_a;
  reg [RATIO_W-1:0] md_word_b;
  reg [RATIO_W-1:0] md_k_quot;
  reg [RATIO_W-1:0] md_k_rem;
  reg [RATIO_W-1:0] md_sum_a;
  reg [RATIO_W-1:0] md_sum_b;

  // Quotients and remainders
  reg [PHASE_W-1:0] md_word_quot;
  reg [RATIO_W-1:0] md_word_rem;
  reg [PHASE_W-1:0] md_sum_quot;
  reg [RATIO_W-1:0] md_sum_rem;

  wire [31:0] md_count = {{(32 - COUNT_W) {1'b0}}, job_count};
  wire md_split = (md_count >= SPLIT_FIRST) && (md_count <= SPLIT_LAST);
  wire md_sum_digit = (md_count >= SUM_FIRST) && (md_count <= DIGIT_LAST);
  wire md_word_digit = (md_count >= WORD_FIRST) && (md_count <= DIGIT_LAST);
  wire md_sum_minus = md_sum_neg ^ (md_count == SUM_FIRST);
  wire md_word_minus = md_word_neg ^ (md_count == WORD_FIRST);

  wire [2*RATIO_W-1:0] md_word_split = split_step(md_word_b, md_word_a, md_word_n);
  wire [2*RATIO_W-1:0] md_k_split = split_step(md_k_rem, md_k_quot, md_word_n);
  wire [2*RATIO_W-1:0] md_sum_split = split_step(md_sum_b, md_sum_a, md_sum_n);

  wire [PHASE_W+RATIO_W-1:0] md_word_next = digit_step(
      md_word_quot, md_word_rem, md_word[WORD_W-1], md_word_minus, md_word_a, md_word_b, md_word_n
  );
  wire [PHASE_W+RATIO_W-1:0] md_sum_next = digit_step(
      md_sum_quot, md_sum_rem, md_sum[SUM_W-1], md_sum_minus, md_sum_a, md_sum_b, md_sum_n
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_word <= {WORD_W{1'b0}};
      md_sum <= {SUM_W{1'b0}};
      md_word_n <= {RATIO_W{1'b0}};
      md_sum_n <= {RATIO_W{1'b0}};
      md_word_neg <= 1'b0;
      md_sum_neg <= 1'b0;
      md_word_a <= {RATIO_W{1'b0}};
      md_word_b <= {RATIO_W{1'b0}};
      md_k_quot <= {RATIO_W{1'b0}};
      md_k_rem <= {RATIO_W{1'b0}};
      md_sum_a <= {RATIO_W{1'b0}};
      md_sum_b <= {RATIO_W{1'b0}};
      md_word_quot <= {PHASE_W{1'b0}};
      md_word_rem <= {RATIO_W{1'b0}};
      md_sum_quot <= {PHASE_W{1'b0}};
      md_sum_rem <= {RATIO_W{1'b0}};
    end else if (job_start) begin
      md_word <= job_word_in;
      md_sum <= job_sum_in;
      md_word_n <= job_word_n;
      md_sum_n <= job_sum_n;
      md_word_neg <= job_word_neg;
      md_sum_neg <= job_sum_neg;
      md_word_a <= job_word_m;
      md_word_b <= {RATIO_W{1'b0}};
      md_k_quot <= job_word_k;
      md_k_rem <= {RATIO_W{1'b0}};
      md_sum_a <= job_sum_m;
      md_sum_b <= {RATIO_W{1'b0}};
      md_word_quot <= {PHASE_W{1'b0}};
      md_word_rem <= {RATIO_W{1'b0}};
      md_sum_quot <= {PHASE_W{1'b0}};
      md_sum_rem <= {RATIO_W{1'b0}};
    end else begin
      // the dividend enters the quotient register and leaves as A, B
      if (md_split) begin
        {md_word_b, md_word_a} <= md_word_split;
        {md_k_rem, md_k_quot}  <= md_k_split;
        {md_sum_b, md_sum_a}   <= md_sum_split;
      end

      if (md_sum_digit) begin
        md_sum <= {md_sum[SUM_W-2:0], md_sum[SUM_W-1]};
        {md_sum_quot, md_sum_rem} <= md_sum_next;
      end

      if (md_word_digit) begin
        md_word <= {md_word[WORD_W-2:0], md_word[WORD_W-1]};
        {md_word_quot, md_word_rem} <= md_word_next;
      end
    end
  end

  // Add K in the load cycle, and give 0 for a divisor of 0
  wire [RATIO_W:0] md_k_sum = {1'b0, md_word_rem} + {1'b0, md_k_rem};
  wire md_k_wrap = md_k_sum >= {1'b0, md_word_n};
  wire [RATIO_W-1:0] md_k_left = md_k_sum[RATIO_W-1:0] - (md_k_wrap ? md_word_n : {RATIO_W{1'b0}});
  wire [PHASE_W-1:0] md_k_quot_wide = {{(PHASE_W - RATIO_W) {1'b0}}, md_k_quot};
  wire md_word_valid = md_word_n != {RATIO_W{1'b0}};
  wire md_sum_valid = md_sum_n != {RATIO_W{1'b0}};

  assign job_word = md_word;
  assign job_sum = md_sum;
  assign job_quot = md_word_valid ?
      md_word_quot + md_k_quot_wide + {{(PHASE_W - 1) {1'b0}}, md_k_wrap} : {PHASE_W{1'b0}};
  assign job_rem = md_word_valid ? md_k_left : {RATIO_W{1'b0}};
  assign job_repay_quot = md_sum_valid ? md_sum_quot : {PHASE_W{1'b0}};
  assign job_repay_rem = md_sum_valid ? md_sum_rem : {RATIO_W{1'b0}};

endmodule
