// Per-channel AGC. Each chip dump is quantized to a 4-bit code by comparing
// its magnitude with seven multiples of the step, so there is no multiplier.
// The step (the gain word) follows the mean prompt magnitude, which we sum
// over a window of 2^reg_agc_window prompt chips and check at the window end.
module gb_agc (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire [3:0] reg_agc_window,
    input wire reg_agc_freeze,
    input wire reg_agc_manual,
    input wire [3:0] reg_agc_target,
    input wire [11:0] reg_agc_gain,
    input wire ddc_early_valid,
    input wire [17:0] ddc_early_i,
    input wire [17:0] ddc_early_q,
    input wire ddc_prompt_valid,
    input wire [17:0] ddc_prompt_i,
    input wire [17:0] ddc_prompt_q,
    input wire ddc_late_valid,
    input wire [17:0] ddc_late_i,
    input wire [17:0] ddc_late_q,
    output wire agc_early_valid,
    output wire [3:0] agc_early_i,
    output wire [3:0] agc_early_q,
    output wire agc_prompt_valid,
    output wire [3:0] agc_prompt_i,
    output wire [3:0] agc_prompt_q,
    output wire agc_late_valid,
    output wire [3:0] agc_late_i,
    output wire [3:0] agc_late_q,
    output wire [11:0] agc_gain
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam GAIN_W = 12;
  localparam [GAIN_W-1:0] GAIN_RST = 12'h100;
  localparam [GAIN_W:0] GAIN_MAX = 13'd4095;
  localparam THRESH_W = 17;
  localparam LEVELS = 7;
  localparam UNIT_W = 3;
  localparam MAG_W = 5;
  localparam COUNT_W = 16;
  localparam SUM_W = 21;
  localparam CMP_W = 25;
  localparam [4:0] TARGET_BASE = 5'd10;
  localparam GRIDS = 3;

  // dump quantizer
  function [GB_LVL_W-1:0] quantize;
    input [GB_DUMP_W-1:0] dump;
    input [THRESH_W*LEVELS-1:0] thresholds;
    reg [GB_DUMP_W-2:0] magnitude;
    reg [UNIT_W-1:0] steps;
    integer level;
    begin
      magnitude = dump[GB_DUMP_W-1] ? ~dump[GB_DUMP_W-2:0] : dump[GB_DUMP_W-2:0];
      steps = {UNIT_W{1'b0}};
      for (level = 0; level < LEVELS; level = level + 1)
      if (magnitude >= thresholds[level*THRESH_W+:THRESH_W]) steps = steps + 1'b1;
      quantize = dump[GB_DUMP_W-1] ? {1'b1, ~steps} : {1'b0, steps};
    end
  endfunction

  // |2v+1| of a code
  function [MAG_W-2:0] level_mag;
    input [GB_LVL_W-1:0] code;
    reg [UNIT_W-1:0] steps;
    begin
      steps = code[GB_LVL_W-1] ? ~code[UNIT_W-1:0] : code[UNIT_W-1:0];
      level_mag = {steps, 1'b1};
    end
  endfunction

  reg [GAIN_W-1:0] agc_step;

  // Thresholds 4jG
  wire [THRESH_W-1:0] agc_step_x4 = {3'd0, agc_step, 2'd0};
  wire [THRESH_W-1:0] agc_step_x8 = {2'd0, agc_step, 3'd0};
  wire [THRESH_W-1:0] agc_step_x16 = {1'd0, agc_step, 4'd0};
  wire [THRESH_W-1:0] agc_step_x32 = {agc_step, 5'd0};
  wire [THRESH_W*LEVELS-1:0] agc_thresholds = {
    agc_step_x32 - agc_step_x4,
    agc_step_x16 + agc_step_x8,
    agc_step_x16 + agc_step_x4,
    agc_step_x16,
    agc_step_x8 + agc_step_x4,
    agc_step_x8,
    agc_step_x4
  };

  // Quantizers of the three grids
  wire [GRIDS-1:0] agc_in_valid = {ddc_late_valid, ddc_prompt_valid, ddc_early_valid};
  wire [GB_DUMP_W*GRIDS-1:0] agc_in_i = {ddc_late_i, ddc_prompt_i, ddc_early_i};
  wire [GB_DUMP_W*GRIDS-1:0] agc_in_q = {ddc_late_q, ddc_prompt_q, ddc_early_q};
  reg [GRIDS-1:0] agc_out_valid;
  reg [GB_LVL_W*GRIDS-1:0] agc_out_i;
  reg [GB_LVL_W*GRIDS-1:0] agc_out_q;
  wire [GB_LVL_W-1:0] agc_prompt_code_i = quantize(ddc_prompt_i, agc_thresholds);
  wire [GB_LVL_W-1:0] agc_prompt_code_q = quantize(ddc_prompt_q, agc_thresholds);
  integer grid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_out_valid <= {GRIDS{1'b0}};
      agc_out_i <= {(GB_LVL_W * GRIDS) {1'b0}};
      agc_out_q <= {(GB_LVL_W * GRIDS) {1'b0}};
    end else if (reg_srst) begin
      agc_out_valid <= {GRIDS{1'b0}};
      agc_out_i <= {(GB_LVL_W * GRIDS) {1'b0}};
      agc_out_q <= {(GB_LVL_W * GRIDS) {1'b0}};
    end else begin
      agc_out_valid <= agc_in_valid;
      for (grid = 0; grid < GRIDS; grid = grid + 1) begin
        if (agc_in_valid[grid]) begin
          agc_out_i[grid*GB_LVL_W+:GB_LVL_W] <= quantize(
              agc_in_i[grid*GB_DUMP_W+:GB_DUMP_W], agc_thresholds
          );
          agc_out_q[grid*GB_LVL_W+:GB_LVL_W] <= quantize(
              agc_in_q[grid*GB_DUMP_W+:GB_DUMP_W], agc_thresholds
          );
        end
      end
    end
  end

  assign agc_early_valid = agc_out_valid[0];
  assign agc_early_i = agc_out_i[0+:GB_LVL_W];
  assign agc_early_q = agc_out_q[0+:GB_LVL_W];
  assign agc_prompt_valid = agc_out_valid[1];
  assign agc_prompt_i = agc_out_i[GB_LVL_W+:GB_LVL_W];
  assign agc_prompt_q = agc_out_q[GB_LVL_W+:GB_LVL_W];
  assign agc_late_valid = agc_out_valid[2];
  assign agc_late_i = agc_out_i[2*GB_LVL_W+:GB_LVL_W];
  assign agc_late_q = agc_out_q[2*GB_LVL_W+:GB_LVL_W];

  // Window count and prompt magnitude
  reg [COUNT_W-1:0] agc_count;
  reg [MAG_W-1:0] agc_mag_s1;
  reg agc_chip_s1;
  reg agc_last_s1;
  wire [COUNT_W:0] agc_count_next = {1'b0, agc_count} + 1'b1;
  wire [COUNT_W:0] agc_window_len = {{COUNT_W{1'b0}}, 1'b1} << reg_agc_window;
  wire agc_window_end = (agc_count_next >= agc_window_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_count   <= {COUNT_W{1'b0}};
      agc_mag_s1  <= {MAG_W{1'b0}};
      agc_chip_s1 <= 1'b0;
      agc_last_s1 <= 1'b0;
    end else if (reg_srst) begin
      agc_count   <= {COUNT_W{1'b0}};
      agc_mag_s1  <= {MAG_W{1'b0}};
      agc_chip_s1 <= 1'b0;
      agc_last_s1 <= 1'b0;
    end else begin
      agc_chip_s1 <= ddc_prompt_valid;
      agc_last_s1 <= ddc_prompt_valid && agc_window_end;
      if (ddc_prompt_valid) begin
        agc_count  <= agc_window_end ? {COUNT_W{1'b0}} : agc_count_next[COUNT_W-1:0];
        agc_mag_s1 <= {1'b0, level_mag(agc_prompt_code_i)} + {1'b0, level_mag(agc_prompt_code_q)};
      end
    end
  end

  // Window sum and gain rule
  reg [SUM_W-1:0] agc_sum;
  wire [SUM_W-1:0] agc_sum_next = agc_sum + {{(SUM_W - MAG_W) {1'b0}}, agc_mag_s1};
  wire [CMP_W-1:0] agc_target =
      {{(CMP_W - 5) {1'b0}}, {1'b0, reg_agc_target} + TARGET_BASE} << reg_agc_window;

  // The target and its multiples are registered every cycle, so the rule of
  // a window end reads the settings of the window's last chip from registers.
  reg [CMP_W-1:0] agc_target_q;
  reg [CMP_W-1:0] agc_target_x2_q;
  reg [CMP_W-1:0] agc_target_x7_q;
  reg [CMP_W-1:0] agc_target_x9_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_target_q <= {CMP_W{1'b0}};
      agc_target_x2_q <= {CMP_W{1'b0}};
      agc_target_x7_q <= {CMP_W{1'b0}};
      agc_target_x9_q <= {CMP_W{1'b0}};
    end else begin
      agc_target_q <= agc_target;
      agc_target_x2_q <= agc_target << 1;
      agc_target_x7_q <= (agc_target << 3) - agc_target;
      agc_target_x9_q <= (agc_target << 3) + agc_target;
    end
  end

  wire [ CMP_W-1:0] agc_measure = {{(CMP_W - SUM_W) {1'b0}}, agc_sum_next};
  wire [  GAIN_W:0] agc_step_wide = {1'b0, agc_step};
  wire [  GAIN_W:0] agc_nudge = (agc_step < 12'd16) ? 13'd1 : {5'd0, agc_step[GAIN_W-1:4]};
  reg  [  GAIN_W:0] agc_step_rule;
  reg  [GAIN_W-1:0] agc_step_new;

  always @(*) begin
    if (agc_measure >= agc_target_x2_q) agc_step_rule = agc_step_wide << 1;
    else if ((agc_measure << 1) < agc_target_q) agc_step_rule = agc_step_wide >> 1;
    else if ((agc_measure << 3) > agc_target_x9_q) agc_step_rule = agc_step_wide + agc_nudge;
    else if ((agc_measure << 3) < agc_target_x7_q) agc_step_rule = agc_step_wide - agc_nudge;
    else agc_step_rule = agc_step_wide;
    if (agc_step_rule > GAIN_MAX) agc_step_new = GAIN_MAX[GAIN_W-1:0];
    else if (agc_step_rule == {(GAIN_W + 1) {1'b0}}) agc_step_new = {{(GAIN_W - 1) {1'b0}}, 1'b1};
    else agc_step_new = agc_step_rule[GAIN_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_sum  <= {SUM_W{1'b0}};
      agc_step <= GAIN_RST;
    end else if (reg_srst) begin
      agc_sum  <= {SUM_W{1'b0}};
      agc_step <= GAIN_RST;
    end else begin
      if (agc_chip_s1) agc_sum <= agc_last_s1 ? {SUM_W{1'b0}} : agc_sum_next;
      if (reg_agc_manual) agc_step <= reg_agc_gain;
      else if (agc_last_s1 && !reg_agc_freeze) agc_step <= agc_step_new;
    end
  end

  assign agc_gain = agc_step;

endmodule
