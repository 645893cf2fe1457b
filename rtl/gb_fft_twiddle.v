// FFT twiddle generator. The angle is folded into the first octant, a coarse
// 33-entry table is rotated by a fine 64-entry table with one complex
// multiply, and the result is unfolded again.
module gb_fft_twiddle (
    input wire clk,
    input wire [12:0] tw_index,
    output reg signed [17:0] tw_re,
    output reg signed [17:0] tw_im
);

  localparam IDX_W = 13;
  localparam OCT_W = 12;
  localparam COARSE_W = 17;
  localparam FSIN_W = 11;
  localparam FDROP_W = 5;
  localparam PROD_W = 34;
  localparam TW_W = 18;
  localparam HALF = 34'sd32768;
  localparam FRAC = 16;

  // fold into the first octant
  wire tw_quad = tw_index[IDX_W-1];
  wire [OCT_W-1:0] tw_quarter = tw_index[OCT_W-1:0];
  wire tw_swap = tw_quarter[OCT_W-1];
  wire [OCT_W-1:0] tw_mirror = -tw_quarter;
  wire [OCT_W-1:0] tw_octant = tw_swap ? tw_mirror : tw_quarter;
  wire [5:0] tw_coarse_idx = tw_octant[11:6];
  wire [5:0] tw_fine_idx = tw_octant[5:0];

  // tables
  reg [2*COARSE_W-1:0] tw_coarse_lut;
  reg [FSIN_W+FDROP_W-1:0] tw_fine_lut;

  always @(*) begin
    case (tw_coarse_idx)
      6'd0: tw_coarse_lut = {17'd65536, 17'd0};
      6'd1: tw_coarse_lut = {17'd65516, 17'd1608};
      6'd2: tw_coarse_lut = {17'd65457, 17'd3216};
      6'd3: tw_coarse_lut = {17'd65358, 17'd4821};
      6'd4: tw_coarse_lut = {17'd65220, 17'd6424};
      6'd5: tw_coarse_lut = {17'd65043, 17'd8022};
      6'd6: tw_coarse_lut = {17'd64827, 17'd9616};
      6'd7: tw_coarse_lut = {17'd64571, 17'd11204};
      6'd8: tw_coarse_lut = {17'd64277, 17'd12785};
      6'd9: tw_coarse_lut = {17'd63944, 17'd14359};
      6'd10: tw_coarse_lut = {17'd63572, 17'd15924};
      6'd11: tw_coarse_lut = {17'd63162, 17'd17479};
      6'd12: tw_coarse_lut = {17'd62714, 17'd19024};
      6'd13: tw_coarse_lut = {17'd62228, 17'd20557};
      6'd14: tw_coarse_lut = {17'd61705, 17'd22078};
      6'd15: tw_coarse_lut = {17'd61145, 17'd23586};
      6'd16: tw_coarse_lut = {17'd60547, 17'd25080};
      6'd17: tw_coarse_lut = {17'd59914, 17'd26558};
      6'd18: tw_coarse_lut = {17'd59244, 17'd28020};
      6'd19: tw_coarse_lut = {17'd58538, 17'd29466};
      6'd20: tw_coarse_lut = {17'd57798, 17'd30893};
      6'd21: tw_coarse_lut = {17'd57022, 17'd32303};
      6'd22: tw_coarse_lut = {17'd56212, 17'd33692};
      6'd23: tw_coarse_lut = {17'd55368, 17'd35062};
      6'd24: tw_coarse_lut = {17'd54491, 17'd36410};
      6'd25: tw_coarse_lut = {17'd53581, 17'd37736};
      6'd26: tw_coarse_lut = {17'd52639, 17'd39040};
      6'd27: tw_coarse_lut = {17'd51665, 17'd40320};
      6'd28: tw_coarse_lut = {17'd50660, 17'd41576};
      6'd29: tw_coarse_lut = {17'd49624, 17'd42806};
      6'd30: tw_coarse_lut = {17'd48559, 17'd44011};
      6'd31: tw_coarse_lut = {17'd47464, 17'd45190};
      6'd32: tw_coarse_lut = {17'd46341, 17'd46341};
      default: tw_coarse_lut = {17'd0, 17'd0};
    endcase
  end

  always @(*) begin
    case (tw_fine_idx)
      6'd0: tw_fine_lut = {11'd0, 5'd0};
      6'd1: tw_fine_lut = {11'd25, 5'd0};
      6'd2: tw_fine_lut = {11'd50, 5'd0};
      6'd3: tw_fine_lut = {11'd75, 5'd0};
      6'd4: tw_fine_lut = {11'd101, 5'd0};
      6'd5: tw_fine_lut = {11'd126, 5'd0};
      6'd6: tw_fine_lut = {11'd151, 5'd0};
      6'd7: tw_fine_lut = {11'd176, 5'd0};
      6'd8: tw_fine_lut = {11'd201, 5'd0};
      6'd9: tw_fine_lut = {11'd226, 5'd0};
      6'd10: tw_fine_lut = {11'd251, 5'd0};
      6'd11: tw_fine_lut = {11'd276, 5'd1};
      6'd12: tw_fine_lut = {11'd302, 5'd1};
      6'd13: tw_fine_lut = {11'd327, 5'd1};
      6'd14: tw_fine_lut = {11'd352, 5'd1};
      6'd15: tw_fine_lut = {11'd377, 5'd1};
      6'd16: tw_fine_lut = {11'd402, 5'd1};
      6'd17: tw_fine_lut = {11'd427, 5'd1};
      6'd18: tw_fine_lut = {11'd452, 5'd2};
      6'd19: tw_fine_lut = {11'd478, 5'd2};
      6'd20: tw_fine_lut = {11'd503, 5'd2};
      6'd21: tw_fine_lut = {11'd528, 5'd2};
      6'd22: tw_fine_lut = {11'd553, 5'd2};
      6'd23: tw_fine_lut = {11'd578, 5'd3};
      6'd24: tw_fine_lut = {11'd603, 5'd3};
      6'd25: tw_fine_lut = {11'd628, 5'd3};
      6'd26: tw_fine_lut = {11'd653, 5'd3};
      6'd27: tw_fine_lut = {11'd679, 5'd4};
      6'd28: tw_fine_lut = {11'd704, 5'd4};
      6'd29: tw_fine_lut = {11'd729, 5'd4};
      6'd30: tw_fine_lut = {11'd754, 5'd4};
      6'd31: tw_fine_lut = {11'd779, 5'd5};
      6'd32: tw_fine_lut = {11'd804, 5'd5};
      6'd33: tw_fine_lut = {11'd829, 5'd5};
      6'd34: tw_fine_lut = {11'd854, 5'd6};
      6'd35: tw_fine_lut = {11'd880, 5'd6};
      6'd36: tw_fine_lut = {11'd905, 5'd6};
      6'd37: tw_fine_lut = {11'd930, 5'd7};
      6'd38: tw_fine_lut = {11'd955, 5'd7};
      6'd39: tw_fine_lut = {11'd980, 5'd7};
      6'd40: tw_fine_lut = {11'd1005, 5'd8};
      6'd41: tw_fine_lut = {11'd1030, 5'd8};
      6'd42: tw_fine_lut = {11'd1056, 5'd9};
      6'd43: tw_fine_lut = {11'd1081, 5'd9};
      6'd44: tw_fine_lut = {11'd1106, 5'd9};
      6'd45: tw_fine_lut = {11'd1131, 5'd10};
      6'd46: tw_fine_lut = {11'd1156, 5'd10};
      6'd47: tw_fine_lut = {11'd1181, 5'd11};
      6'd48: tw_fine_lut = {11'd1206, 5'd11};
      6'd49: tw_fine_lut = {11'd1231, 5'd12};
      6'd50: tw_fine_lut = {11'd1257, 5'd12};
      6'd51: tw_fine_lut = {11'd1282, 5'd13};
      6'd52: tw_fine_lut = {11'd1307, 5'd13};
      6'd53: tw_fine_lut = {11'd1332, 5'd14};
      6'd54: tw_fine_lut = {11'd1357, 5'd14};
      6'd55: tw_fine_lut = {11'd1382, 5'd15};
      6'd56: tw_fine_lut = {11'd1407, 5'd15};
      6'd57: tw_fine_lut = {11'd1432, 5'd16};
      6'd58: tw_fine_lut = {11'd1458, 5'd16};
      6'd59: tw_fine_lut = {11'd1483, 5'd17};
      6'd60: tw_fine_lut = {11'd1508, 5'd17};
      6'd61: tw_fine_lut = {11'd1533, 5'd18};
      6'd62: tw_fine_lut = {11'd1558, 5'd19};
      6'd63: tw_fine_lut = {11'd1583, 5'd19};
      default: tw_fine_lut = {11'd0, 5'd0};
    endcase
  end

  reg [COARSE_W-1:0] tw_ccos_s1;
  reg [COARSE_W-1:0] tw_csin_s1;
  reg [FSIN_W-1:0] tw_fsin_s1;
  reg [FDROP_W-1:0] tw_fdrop_s1;
  reg tw_swap_s1;
  reg tw_quad_s1;

  always @(posedge clk) begin
    tw_ccos_s1  <= tw_coarse_lut[2*COARSE_W-1:COARSE_W];
    tw_csin_s1  <= tw_coarse_lut[COARSE_W-1:0];
    tw_fsin_s1  <= tw_fine_lut[FSIN_W+FDROP_W-1:FDROP_W];
    tw_fdrop_s1 <= tw_fine_lut[FDROP_W-1:0];
    tw_swap_s1  <= tw_swap;
    tw_quad_s1  <= tw_quad;
  end

  // coarse times fine
  // The two products of each part are added in the cycle of the products, so
  // that the last stage adds only two words before the unfolding.
  reg [PROD_W-1:0] tw_cos_less_s2;
  reg [PROD_W-1:0] tw_sin_more_s2;
  reg [COARSE_W-1:0] tw_ccos_s2;
  reg [COARSE_W-1:0] tw_csin_s2;
  reg tw_swap_s2;
  reg tw_quad_s2;

  always @(posedge clk) begin
    tw_cos_less_s2 <= tw_ccos_s1 * tw_fdrop_s1 + tw_csin_s1 * tw_fsin_s1;
    tw_sin_more_s2 <= tw_ccos_s1 * tw_fsin_s1 - tw_csin_s1 * tw_fdrop_s1;
    tw_ccos_s2 <= tw_ccos_s1;
    tw_csin_s2 <= tw_csin_s1;
    tw_swap_s2 <= tw_swap_s1;
    tw_quad_s2 <= tw_quad_s1;
  end

  // round and unfold
  // The sums are 0 to 2^32 + 2^15, so bit 33 and the rounded-off bits stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] tw_cos_sum = {tw_ccos_s2, 16'd0} - tw_cos_less_s2 + HALF;
  wire [PROD_W-1:0] tw_sin_sum = {tw_csin_s2, 16'd0} + tw_sin_more_s2 + HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TW_W-1:0] tw_cos_oct = {1'b0, tw_cos_sum[FRAC+COARSE_W-1:FRAC]};
  wire signed [TW_W-1:0] tw_sin_oct = {1'b0, tw_sin_sum[FRAC+COARSE_W-1:FRAC]};
  wire signed [TW_W-1:0] tw_cos_quarter = tw_swap_s2 ? tw_sin_oct : tw_cos_oct;
  wire signed [TW_W-1:0] tw_sin_quarter = tw_swap_s2 ? tw_cos_oct : tw_sin_oct;

  always @(posedge clk) begin
    if (tw_quad_s2) begin
      tw_re <= -tw_sin_quarter;
      tw_im <= -tw_cos_quarter;
    end else begin
      tw_re <= tw_cos_quarter;
      tw_im <= -tw_sin_quarter;
    end
  end

endmodule
