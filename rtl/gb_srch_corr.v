// Code search correlator. Every chip of the served channel is shifted into a
// 256-entry window, and the magnitude sum A follows it. A run walks the 256
// code products in order, 16 taps per cycle (12 at N = 64), and hands finished
// segments to the chain as up to three |T|^2/4 values per cycle.
module gb_srch_corr (
    input wire clk,
    input wire rst_n,
    input wire srch_clear,
    input wire [2:0] srch_nlog2,
    input wire srch_code_shift,
    input wire srch_code_bit,
    input wire srch_chip_valid,
    input wire [3:0] srch_chip_i,
    input wire [3:0] srch_chip_q,
    input wire srch_run_start,
    output wire [13:0] srch_amag,
    output wire srch_run_busy,
    output wire srch_row_read,
    output wire srch_q_valid,
    output wire [6:0] srch_q_seg,
    output wire [1:0] srch_q_count,
    output wire [68:0] srch_q_sum
);
  localparam TAPS = 16;
  localparam LVL_W = 5;
  localparam ENTRY_W = 8;
  localparam WIN = 256;
  localparam WIN_W = WIN * ENTRY_W;
  localparam G4_W = 7;
  localparam G8_W = 8;
  localparam G16_W = 9;
  localparam T_W = 13;
  localparam HALF_W = 12;
  localparam SQ_W = 22;
  localparam Q_W = 23;
  localparam A_W = 14;
  localparam MAG_W = 6;
  localparam SEG_W = 7;
  localparam K_W = 5;
  localparam A_CLEAR = 14'd768;
  localparam NLOG2_M8 = 3'd5;
  localparam NLOG2_M4 = 3'd6;
  localparam K_LAST_WIDE = 5'd15;
  localparam K_LAST_M4 = 5'd21;

  // magnitude table, round(2*sqrt(a*a+b*b)) for odd a, b
  function [MAG_W-1:0] srch_mag;
    input [5:0] sel;
    begin
      case (sel)
        6'd0: srch_mag = 6'd3;
        6'd1: srch_mag = 6'd6;
        6'd2: srch_mag = 6'd10;
        6'd3: srch_mag = 6'd14;
        6'd4: srch_mag = 6'd18;
        6'd5: srch_mag = 6'd22;
        6'd6: srch_mag = 6'd26;
        6'd7: srch_mag = 6'd30;
        6'd8: srch_mag = 6'd6;
        6'd9: srch_mag = 6'd8;
        6'd10: srch_mag = 6'd12;
        6'd11: srch_mag = 6'd15;
        6'd12: srch_mag = 6'd19;
        6'd13: srch_mag = 6'd23;
        6'd14: srch_mag = 6'd27;
        6'd15: srch_mag = 6'd31;
        6'd16: srch_mag = 6'd10;
        6'd17: srch_mag = 6'd12;
        6'd18: srch_mag = 6'd14;
        6'd19: srch_mag = 6'd17;
        6'd20: srch_mag = 6'd21;
        6'd21: srch_mag = 6'd24;
        6'd22: srch_mag = 6'd28;
        6'd23: srch_mag = 6'd32;
        6'd24: srch_mag = 6'd14;
        6'd25: srch_mag = 6'd15;
        6'd26: srch_mag = 6'd17;
        6'd27: srch_mag = 6'd20;
        6'd28: srch_mag = 6'd23;
        6'd29: srch_mag = 6'd26;
        6'd30: srch_mag = 6'd30;
        6'd31: srch_mag = 6'd33;
        6'd32: srch_mag = 6'd18;
        6'd33: srch_mag = 6'd19;
        6'd34: srch_mag = 6'd21;
        6'd35: srch_mag = 6'd23;
        6'd36: srch_mag = 6'd25;
        6'd37: srch_mag = 6'd28;
        6'd38: srch_mag = 6'd32;
        6'd39: srch_mag = 6'd35;
        6'd40: srch_mag = 6'd22;
        6'd41: srch_mag = 6'd23;
        6'd42: srch_mag = 6'd24;
        6'd43: srch_mag = 6'd26;
        6'd44: srch_mag = 6'd28;
        6'd45: srch_mag = 6'd31;
        6'd46: srch_mag = 6'd34;
        6'd47: srch_mag = 6'd37;
        6'd48: srch_mag = 6'd26;
        6'd49: srch_mag = 6'd27;
        6'd50: srch_mag = 6'd28;
        6'd51: srch_mag = 6'd30;
        6'd52: srch_mag = 6'd32;
        6'd53: srch_mag = 6'd34;
        6'd54: srch_mag = 6'd37;
        6'd55: srch_mag = 6'd40;
        6'd56: srch_mag = 6'd30;
        6'd57: srch_mag = 6'd31;
        6'd58: srch_mag = 6'd32;
        6'd59: srch_mag = 6'd33;
        6'd60: srch_mag = 6'd35;
        6'd61: srch_mag = 6'd37;
        6'd62: srch_mag = 6'd40;
        6'd63: srch_mag = 6'd42;
        default: srch_mag = 6'd0;
      endcase
    end
  endfunction

  function [2:0] srch_mag_index;
    input [3:0] code;
    begin
      srch_mag_index = code[3] ? ~code[2:0] : code[2:0];
    end
  endfunction

  wire srch_mode_m8 = (srch_nlog2 == NLOG2_M8);
  wire srch_mode_m4 = (srch_nlog2 == NLOG2_M4);
  wire srch_mode_wide = ~srch_mode_m8 & ~srch_mode_m4;
  wire [3:0] srch_seg_len_m1 = 4'd15 >> srch_nlog2;

  // sample window and magnitude sum
  reg [WIN_W-1:0] srch_window;
  reg [A_W-1:0] srch_amag_r;
  wire [7:0] srch_oldest = srch_window[WIN_W-1-:ENTRY_W];
  wire [MAG_W-1:0] srch_mag_new = srch_mag(
      {srch_mag_index(srch_chip_i), srch_mag_index(srch_chip_q)}
  );
  wire [MAG_W-1:0] srch_mag_old = srch_mag(
      {srch_mag_index(srch_oldest[7:4]), srch_mag_index(srch_oldest[3:0])}
  );

  always @(posedge clk) begin
    if (srch_clear) srch_window <= {WIN_W{1'b0}};
    else if (srch_chip_valid)
      srch_window <= {srch_window[WIN_W-ENTRY_W-1:0], srch_chip_i, srch_chip_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srch_amag_r <= A_CLEAR;
    else if (srch_clear) srch_amag_r <= A_CLEAR;
    else if (srch_chip_valid)
      srch_amag_r <= srch_amag_r + {{(A_W - MAG_W) {1'b0}}, srch_mag_new}
                     - {{(A_W - MAG_W) {1'b0}}, srch_mag_old};
  end

  assign srch_amag = srch_amag_r;

  // run control
  reg [1:0] srch_start_wait;
  reg srch_run;
  reg [K_W-1:0] srch_k;
  reg [3:0] srch_seg_cycle;
  // one-hot tap window block
  reg [15:0] srch_block;
  reg [SEG_W-1:0] srch_seg_next;

  wire srch_k_last = srch_mode_m4 ? (srch_k == K_LAST_M4) : (srch_k == K_LAST_WIDE);
  wire srch_seg_end = srch_mode_wide ? (srch_seg_cycle == srch_seg_len_m1) : 1'b1;
  wire [1:0] srch_count_s0 = srch_mode_wide ? 2'd1 :
                             srch_mode_m8 ? 2'd2 :
                             srch_k_last ? 2'd1 : 2'd3;

  // The run starts two cycles after its chip, which the products and the
  // squares make up by going to the next stage without a register. The last
  // tap cycle, 24 at N = 64, still comes before the next chip, because chips
  // are at least 26 cycles apart.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srch_start_wait <= 2'b00;
    else if (srch_clear) srch_start_wait <= 2'b00;
    else srch_start_wait <= {srch_start_wait[0], srch_run_start};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_run <= 1'b0;
      srch_k <= {K_W{1'b0}};
      srch_seg_cycle <= 4'd0;
      srch_block <= 16'd1;
      srch_seg_next <= {{(SEG_W - 1) {1'b0}}, 1'b1};
    end else if (srch_clear) begin
      srch_run <= 1'b0;
      srch_k <= {K_W{1'b0}};
      srch_seg_cycle <= 4'd0;
      srch_block <= 16'd1;
      srch_seg_next <= {{(SEG_W - 1) {1'b0}}, 1'b1};
    end else if (srch_start_wait[1]) begin
      srch_run <= 1'b1;
      srch_k <= {K_W{1'b0}};
      srch_seg_cycle <= 4'd0;
      srch_block <= 16'd1 << srch_seg_len_m1;
      srch_seg_next <= {{(SEG_W - 1) {1'b0}}, 1'b1};
    end else if (srch_run) begin
      srch_k <= srch_k + 1'b1;
      if (srch_k_last) srch_run <= 1'b0;
      if (srch_seg_end) begin
        srch_seg_cycle <= 4'd0;
        srch_block <= 16'd1 << srch_seg_len_m1;
        srch_seg_next <= srch_seg_next + {5'd0, srch_count_s0};
      end else begin
        srch_seg_cycle <= srch_seg_cycle + 1'b1;
        srch_block <= srch_block >> 1;
      end
    end
  end

  assign srch_run_busy = srch_run || (srch_start_wait != 2'b00);

  // code register
  reg [WIN-1:0] srch_code;

  always @(posedge clk) begin
    if (srch_code_shift) srch_code <= {srch_code_bit, srch_code[WIN-1:1]};
    else if (srch_run) begin
      if (!srch_mode_m4) srch_code <= {srch_code[15:0], srch_code[WIN-1:16]};
      else if (srch_k_last) srch_code <= {srch_code[3:0], srch_code[WIN-1:4]};
      else srch_code <= {srch_code[11:0], srch_code[WIN-1:12]};
    end
  end

  // taps
  wire [TAPS*LVL_W-1:0] srch_prod_i_s0;
  wire [TAPS*LVL_W-1:0] srch_prod_q_s0;

  genvar lane;
  generate
    for (lane = 0; lane < TAPS; lane = lane + 1) begin : g_tap
      reg [ENTRY_W-1:0] srch_tap_wide;
      reg [ENTRY_W-1:0] srch_tap;
      integer blk;

      always @* begin
        srch_tap_wide = {ENTRY_W{1'b0}};
        for (blk = 0; blk < 16; blk = blk + 1)
        srch_tap_wide = srch_tap_wide |
                        ({ENTRY_W{srch_block[blk]}} & srch_window[(16*blk+15-lane)*ENTRY_W+:ENTRY_W]);
      end

      always @* begin
        if (srch_mode_m4) srch_tap = srch_window[(3-(lane%4))*ENTRY_W+:ENTRY_W];
        else if (srch_mode_m8) srch_tap = srch_window[(7-(lane%8))*ENTRY_W+:ENTRY_W];
        else srch_tap = srch_tap_wide;
      end

      wire srch_tap_on = !srch_mode_m4 || (lane < 4) || ((lane < 12) && !srch_k_last);
      wire signed [LVL_W-1:0] srch_lvl_i = {srch_tap[7:4], 1'b1};
      wire signed [LVL_W-1:0] srch_lvl_q = {srch_tap[3:0], 1'b1};
      wire srch_neg = srch_code[lane];

      assign srch_prod_i_s0[lane*LVL_W+:LVL_W] = !srch_tap_on ? {LVL_W{1'b0}} :
                                                 srch_neg ? -srch_lvl_i : srch_lvl_i;
      assign srch_prod_q_s0[lane*LVL_W+:LVL_W] = !srch_tap_on ? {LVL_W{1'b0}} :
                                                 srch_neg ? -srch_lvl_q : srch_lvl_q;
    end
  endgenerate

  // stage 1, products
  wire [TAPS*LVL_W-1:0] srch_prod_i_s1 = srch_prod_i_s0;
  wire [TAPS*LVL_W-1:0] srch_prod_q_s1 = srch_prod_q_s0;
  wire srch_valid_s1 = srch_run;
  wire srch_first_s1 = srch_run & (srch_k == {K_W{1'b0}});
  wire srch_emit_s1 = srch_run & srch_seg_end;
  wire srch_seg_start_s1 = (srch_seg_cycle == 4'd0);
  wire [SEG_W-1:0] srch_seg_s1 = srch_seg_next;
  wire [1:0] srch_count_s1 = srch_count_s0;

  // stage 2, adder tree
  reg signed [G4_W-1:0] srch_g4_i;
  reg signed [G4_W-1:0] srch_g4_q;
  reg [4*G4_W-1:0] srch_g4_i_s2;
  reg [4*G4_W-1:0] srch_g4_q_s2;
  reg [2*G8_W-1:0] srch_g8_i_s2;
  reg [2*G8_W-1:0] srch_g8_q_s2;
  reg signed [G16_W-1:0] srch_g16_i_s2;
  reg signed [G16_W-1:0] srch_g16_q_s2;
  reg [4*G4_W-1:0] srch_g4_i_s1;
  reg [4*G4_W-1:0] srch_g4_q_s1;
  integer group;
  integer tap;

  always @* begin
    srch_g4_i_s1 = {4 * G4_W{1'b0}};
    srch_g4_q_s1 = {4 * G4_W{1'b0}};
    for (group = 0; group < 4; group = group + 1) begin
      srch_g4_i = {G4_W{1'b0}};
      srch_g4_q = {G4_W{1'b0}};
      for (tap = 0; tap < 4; tap = tap + 1) begin
        srch_g4_i = srch_g4_i + {{(G4_W - LVL_W) {srch_prod_i_s1[(4*group+tap)*LVL_W+LVL_W-1]}},
                                 srch_prod_i_s1[(4*group+tap)*LVL_W+:LVL_W]};
        srch_g4_q = srch_g4_q + {{(G4_W - LVL_W) {srch_prod_q_s1[(4*group+tap)*LVL_W+LVL_W-1]}},
                                 srch_prod_q_s1[(4*group+tap)*LVL_W+:LVL_W]};
      end
      srch_g4_i_s1[group*G4_W+:G4_W] = srch_g4_i;
      srch_g4_q_s1[group*G4_W+:G4_W] = srch_g4_q;
    end
  end

  wire signed [G8_W-1:0] srch_g8_i0_s1 = $signed(
      srch_g4_i_s1[0+:G4_W]
  ) + $signed(
      srch_g4_i_s1[G4_W+:G4_W]
  );
  wire signed [G8_W-1:0] srch_g8_i1_s1 = $signed(
      srch_g4_i_s1[2*G4_W+:G4_W]
  ) + $signed(
      srch_g4_i_s1[3*G4_W+:G4_W]
  );
  wire signed [G8_W-1:0] srch_g8_q0_s1 = $signed(
      srch_g4_q_s1[0+:G4_W]
  ) + $signed(
      srch_g4_q_s1[G4_W+:G4_W]
  );
  wire signed [G8_W-1:0] srch_g8_q1_s1 = $signed(
      srch_g4_q_s1[2*G4_W+:G4_W]
  ) + $signed(
      srch_g4_q_s1[3*G4_W+:G4_W]
  );

  reg srch_valid_s2;
  reg srch_first_s2;
  reg srch_emit_s2;
  reg srch_seg_start_s2;
  reg [SEG_W-1:0] srch_seg_s2;
  reg [1:0] srch_count_s2;

  always @(posedge clk) begin
    srch_g4_i_s2 <= srch_g4_i_s1;
    srch_g4_q_s2 <= srch_g4_q_s1;
    srch_g8_i_s2 <= {srch_g8_i1_s1, srch_g8_i0_s1};
    srch_g8_q_s2 <= {srch_g8_q1_s1, srch_g8_q0_s1};
    srch_g16_i_s2 <= srch_g8_i0_s1 + srch_g8_i1_s1;
    srch_g16_q_s2 <= srch_g8_q0_s1 + srch_g8_q1_s1;
    srch_seg_s2 <= srch_seg_s1;
    srch_count_s2 <= srch_count_s1;
    srch_seg_start_s2 <= srch_seg_start_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_s2 <= 1'b0;
      srch_first_s2 <= 1'b0;
      srch_emit_s2  <= 1'b0;
    end else begin
      srch_valid_s2 <= srch_valid_s1 & ~srch_clear;
      srch_first_s2 <= srch_first_s1 & ~srch_clear;
      srch_emit_s2  <= srch_emit_s1 & ~srch_clear;
    end
  end

  // stage 3, segment sums
  reg signed [T_W-1:0] srch_acc_i;
  reg signed [T_W-1:0] srch_acc_q;
  wire signed [T_W-1:0] srch_acc_i_next = (srch_seg_start_s2 ? {T_W{1'b0}} : srch_acc_i) +
      {{(T_W - G16_W) {srch_g16_i_s2[G16_W-1]}}, srch_g16_i_s2};
  wire signed [T_W-1:0] srch_acc_q_next = (srch_seg_start_s2 ? {T_W{1'b0}} : srch_acc_q) +
      {{(T_W - G16_W) {srch_g16_q_s2[G16_W-1]}}, srch_g16_q_s2};
  // T is even, so bit 0 of each slot is never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [3*T_W-1:0] srch_t_i_s3;
  reg [3*T_W-1:0] srch_t_q_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg srch_valid_s3;
  reg srch_first_s3;
  reg [SEG_W-1:0] srch_seg_s3;
  reg [1:0] srch_count_s3;

  always @(posedge clk) begin
    if (srch_valid_s2) begin
      srch_acc_i <= srch_acc_i_next;
      srch_acc_q <= srch_acc_q_next;
    end
    if (srch_mode_wide) begin
      srch_t_i_s3 <= {{(2 * T_W) {1'b0}}, srch_acc_i_next};
      srch_t_q_s3 <= {{(2 * T_W) {1'b0}}, srch_acc_q_next};
    end else if (srch_mode_m8) begin
      srch_t_i_s3 <= {
        {T_W{1'b0}},
        {{(T_W - G8_W) {srch_g8_i_s2[2*G8_W-1]}}, srch_g8_i_s2[G8_W+:G8_W]},
        {{(T_W - G8_W) {srch_g8_i_s2[G8_W-1]}}, srch_g8_i_s2[0+:G8_W]}
      };
      srch_t_q_s3 <= {
        {T_W{1'b0}},
        {{(T_W - G8_W) {srch_g8_q_s2[2*G8_W-1]}}, srch_g8_q_s2[G8_W+:G8_W]},
        {{(T_W - G8_W) {srch_g8_q_s2[G8_W-1]}}, srch_g8_q_s2[0+:G8_W]}
      };
    end else begin
      srch_t_i_s3 <= {
        {{(T_W - G4_W) {srch_g4_i_s2[3*G4_W-1]}}, srch_g4_i_s2[2*G4_W+:G4_W]},
        {{(T_W - G4_W) {srch_g4_i_s2[2*G4_W-1]}}, srch_g4_i_s2[G4_W+:G4_W]},
        {{(T_W - G4_W) {srch_g4_i_s2[G4_W-1]}}, srch_g4_i_s2[0+:G4_W]}
      };
      srch_t_q_s3 <= {
        {{(T_W - G4_W) {srch_g4_q_s2[3*G4_W-1]}}, srch_g4_q_s2[2*G4_W+:G4_W]},
        {{(T_W - G4_W) {srch_g4_q_s2[2*G4_W-1]}}, srch_g4_q_s2[G4_W+:G4_W]},
        {{(T_W - G4_W) {srch_g4_q_s2[G4_W-1]}}, srch_g4_q_s2[0+:G4_W]}
      };
    end
    srch_seg_s3   <= srch_seg_s2;
    srch_count_s3 <= srch_count_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_s3 <= 1'b0;
      srch_first_s3 <= 1'b0;
    end else begin
      srch_valid_s3 <= srch_valid_s2 & srch_emit_s2 & ~srch_clear;
      srch_first_s3 <= srch_first_s2 & ~srch_clear;
    end
  end

  // stage 4, squares of T/2 (exact, both parts of T are even), in the cycle
  // after the segment sums
  wire [3*SQ_W-1:0] srch_sq_i_s4;
  wire [3*SQ_W-1:0] srch_sq_q_s4;
  wire srch_valid_s4 = srch_valid_s3;
  wire srch_first_s4 = srch_first_s3;
  wire [SEG_W-1:0] srch_seg_s4 = srch_seg_s3;
  wire [1:0] srch_count_s4 = srch_count_s3;

  genvar slot;
  generate
    for (slot = 0; slot < 3; slot = slot + 1) begin : g_square
      wire signed [  HALF_W-1:0] srch_half_i = srch_t_i_s3[slot*T_W+1+:HALF_W];
      wire signed [  HALF_W-1:0] srch_half_q = srch_t_q_s3[slot*T_W+1+:HALF_W];
      // |T/2| is at most 1,920, so the square fits in 22 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*HALF_W-1:0] srch_square_i = srch_half_i * srch_half_i;
      wire signed [2*HALF_W-1:0] srch_square_q = srch_half_q * srch_half_q;
      /* verilator lint_on UNUSEDSIGNAL */

      assign srch_sq_i_s4[slot*SQ_W+:SQ_W] = srch_square_i[SQ_W-1:0];
      assign srch_sq_q_s4[slot*SQ_W+:SQ_W] = srch_square_q[SQ_W-1:0];
    end
  endgenerate


  assign srch_row_read = srch_first_s4;

  // stage 5, |T|^2/4
  reg [3*Q_W-1:0] srch_q_s5;
  reg srch_valid_s5;
  reg [SEG_W-1:0] srch_seg_s5;
  reg [1:0] srch_count_s5;

  always @(posedge clk) begin
    srch_q_s5[0+:Q_W] <= {1'b0, srch_sq_i_s4[0+:SQ_W]} + {1'b0, srch_sq_q_s4[0+:SQ_W]};
    srch_q_s5[Q_W+:Q_W] <= {1'b0, srch_sq_i_s4[SQ_W+:SQ_W]} + {1'b0, srch_sq_q_s4[SQ_W+:SQ_W]};
    srch_q_s5[2*Q_W+:Q_W] <= {1'b0, srch_sq_i_s4[2*SQ_W+:SQ_W]} + {1'b0, srch_sq_q_s4[2*SQ_W+:SQ_W]};
    srch_seg_s5 <= srch_seg_s4;
    srch_count_s5 <= srch_count_s4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srch_valid_s5 <= 1'b0;
    else srch_valid_s5 <= srch_valid_s4 & ~srch_clear;
  end

  assign srch_q_valid = srch_valid_s5;
  assign srch_q_seg   = srch_seg_s5;
  assign srch_q_count = srch_count_s5;
  assign srch_q_sum   = srch_q_s5;

endmodule
