// One radix-2 butterfly lane of the FFT engine. We form B times the twiddle in
// the first stage and both sums with a single rounding, the optional halving
// and saturation in the second, so results leave two cycles after the
// operands arrive. bfly_big flags a result part outside -8192..8191 for the
// block-floating-point decision of the next stage.
module gb_fft_bfly (
    input wire clk,
    input wire [31:0] bfly_a,
    input wire [31:0] bfly_b,
    input wire signed [17:0] bfly_wr,
    input wire signed [17:0] bfly_wi,
    input wire bfly_sc,
    output reg [31:0] bfly_x0,
    output reg [31:0] bfly_x1,
    output reg bfly_big
);

  localparam HALF_W = 16;
  localparam TW_W = 18;
  localparam PROD_W = HALF_W + TW_W;
  localparam SUM_W = PROD_W + 3;
  localparam FRAC = 16;
  localparam signed [SUM_W-1:0] MAX_OUT = 37'sd32767;
  localparam signed [SUM_W-1:0] MIN_OUT = -37'sd32768;
  localparam SMALL_W = 14;

  wire signed [HALF_W-1:0] bfly_ar = bfly_a[31:16];
  wire signed [HALF_W-1:0] bfly_ai = bfly_a[15:0];
  wire signed [HALF_W-1:0] bfly_br = bfly_b[31:16];
  wire signed [HALF_W-1:0] bfly_bi = bfly_b[15:0];

  // products
  reg signed [PROD_W-1:0] bfly_br_wr_s1;
  reg signed [PROD_W-1:0] bfly_bi_wi_s1;
  reg signed [PROD_W-1:0] bfly_br_wi_s1;
  reg signed [PROD_W-1:0] bfly_bi_wr_s1;
  reg signed [HALF_W-1:0] bfly_ar_s1;
  reg signed [HALF_W-1:0] bfly_ai_s1;
  reg bfly_sc_s1;

  always @(posedge clk) begin
    bfly_br_wr_s1 <= bfly_br * bfly_wr;
    bfly_bi_wi_s1 <= bfly_bi * bfly_wi;
    bfly_br_wi_s1 <= bfly_br * bfly_wi;
    bfly_bi_wr_s1 <= bfly_bi * bfly_wr;
    bfly_ar_s1 <= bfly_ar;
    bfly_ai_s1 <= bfly_ai;
    bfly_sc_s1 <= bfly_sc;
  end

  // sums with one rounding
  localparam EXT_W = SUM_W - PROD_W;
  localparam UP_W = SUM_W - HALF_W - FRAC;

  wire signed [SUM_W-1:0] bfly_br_wr = {{EXT_W{bfly_br_wr_s1[PROD_W-1]}}, bfly_br_wr_s1};
  wire signed [SUM_W-1:0] bfly_bi_wi = {{EXT_W{bfly_bi_wi_s1[PROD_W-1]}}, bfly_bi_wi_s1};
  wire signed [SUM_W-1:0] bfly_br_wi = {{EXT_W{bfly_br_wi_s1[PROD_W-1]}}, bfly_br_wi_s1};
  wire signed [SUM_W-1:0] bfly_bi_wr = {{EXT_W{bfly_bi_wr_s1[PROD_W-1]}}, bfly_bi_wr_s1};
  wire signed [SUM_W-1:0] bfly_pr = bfly_br_wr - bfly_bi_wi;
  wire signed [SUM_W-1:0] bfly_pi = bfly_br_wi + bfly_bi_wr;
  wire signed [SUM_W-1:0] bfly_ar_up = {{UP_W{bfly_ar_s1[HALF_W-1]}}, bfly_ar_s1, {FRAC{1'b0}}};
  wire signed [SUM_W-1:0] bfly_ai_up = {{UP_W{bfly_ai_s1[HALF_W-1]}}, bfly_ai_s1, {FRAC{1'b0}}};
  wire signed [SUM_W-1:0] bfly_rnd = bfly_sc_s1 ? (37'sd1 <<< FRAC) : (37'sd1 <<< (FRAC - 1));

  wire signed [SUM_W-1:0] bfly_sum_r0 = bfly_ar_up + bfly_pr + bfly_rnd;
  wire signed [SUM_W-1:0] bfly_sum_i0 = bfly_ai_up + bfly_pi + bfly_rnd;
  wire signed [SUM_W-1:0] bfly_sum_r1 = bfly_ar_up - bfly_pr + bfly_rnd;
  wire signed [SUM_W-1:0] bfly_sum_i1 = bfly_ai_up - bfly_pi + bfly_rnd;

  function automatic [HALF_W-1:0] scale_sat;
    input signed [SUM_W-1:0] sum;
    input sc;
    reg signed [SUM_W-1:0] shifted;
    begin
      shifted = sc ? (sum >>> (FRAC + 1)) : (sum >>> FRAC);
      if (shifted > MAX_OUT) scale_sat = MAX_OUT[HALF_W-1:0];
      else if (shifted < MIN_OUT) scale_sat = MIN_OUT[HALF_W-1:0];
      else scale_sat = shifted[HALF_W-1:0];
    end
  endfunction

  // A part is big when it leaves -8192..8191, that is when the sum bits
  // above its 14 low bits after the shift are not all equal. Saturation
  // keeps a part big, so the flag is taken from the sum, ahead of the clamp.
  function automatic out_big;
    input signed [SUM_W-1:0] sum;
    input sc;
    reg [SUM_W-FRAC-SMALL_W:0] top;
    begin
      top = sc ? {sum[SUM_W-1], sum[SUM_W-1:FRAC+SMALL_W]} : sum[SUM_W-1:FRAC+SMALL_W-1];
      out_big = !((&top) || (~|top));
    end
  endfunction

  wire [HALF_W-1:0] bfly_r0 = scale_sat(bfly_sum_r0, bfly_sc_s1);
  wire [HALF_W-1:0] bfly_i0 = scale_sat(bfly_sum_i0, bfly_sc_s1);
  wire [HALF_W-1:0] bfly_r1 = scale_sat(bfly_sum_r1, bfly_sc_s1);
  wire [HALF_W-1:0] bfly_i1 = scale_sat(bfly_sum_i1, bfly_sc_s1);

  wire bfly_big_r0 = out_big(bfly_sum_r0, bfly_sc_s1);
  wire bfly_big_i0 = out_big(bfly_sum_i0, bfly_sc_s1);
  wire bfly_big_r1 = out_big(bfly_sum_r1, bfly_sc_s1);
  wire bfly_big_i1 = out_big(bfly_sum_i1, bfly_sc_s1);

  always @(posedge clk) begin
    bfly_x0  <= {bfly_r0, bfly_i0};
    bfly_x1  <= {bfly_r1, bfly_i1};
    bfly_big <= bfly_big_r0 | bfly_big_i0 | bfly_big_r1 | bfly_big_i1;
  end

endmodule
