// Code NCO and code generators of one tracking channel. The NCO sets the
// prompt chip grid, and the early and late grids sit delta ahead of and
// behind it, so all three strobes come from the same phase. A tracking
// generator follows the prompt index, and each grid's chip index and code bit
// ride a fixed delay line to meet its AGC code. A second generator replays
// the code from a given chip for the search.
module gb_trk_code (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire [31:0] reg_code_fcw,
    input wire [9:0] reg_g1_taps,
    input wire [9:0] reg_g2_taps,
    input wire [9:0] reg_g1_init,
    input wire [9:0] reg_g2_init,
    input wire [4:0] reg_spacing,
    input wire seq_half_chip,
    input wire loop_code_valid,
    input wire [31:0] loop_code_offset,
    input wire seq_slew_valid,
    input wire [10:0] seq_slew_chips,
    input wire [7:0] seq_slew_frac,
    input wire srch_code_req,
    input wire [9:0] srch_code_start,
    output wire trk_early_stb,
    output wire trk_prompt_stb,
    output wire trk_late_stb,
    output wire [9:0] trk_early_chip,
    output wire trk_early_code,
    output wire [9:0] trk_prompt_chip,
    output wire trk_prompt_code,
    output wire [9:0] trk_late_chip,
    output wire trk_late_code,
    output wire trk_code_valid,
    output wire trk_code_bit,
    output wire [9:0] trk_code_chip,
    output wire [31:0] trk_code_frac,
    output wire [31:0] trk_code_epoch
);

  // The shared header is included whole, so most of its names are unused.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam STEP_W = 13;
  localparam SLEW_W = 11;
  localparam DELTA_W = GB_CODE_FRAC_W + GB_SPACING_W;
  localparam [STEP_W-1:0] CODE_LEN = 13'd1023;
  localparam [STEP_W-1:0] CODE_LEN2 = 13'd2046;
  localparam [GB_CHIP_W-1:0] LAST_CHIP = 10'd1022;
  localparam [GB_LFSR_W-1:0] LFSR_RST = 10'h3FF;
  localparam AHEAD = 2;
  localparam FAST_STEPS = 4;
  localparam DELAY = 6;
  localparam INFO_W = GB_CHIP_W + 1;
  localparam GRIDS = 3;
  localparam LOAD_W = 9;
  localparam [LOAD_W-1:0] LOAD_LEN = 9'd256;
  localparam [GB_CODE_FRAC_W-1:0] HALF_CHIP = 32'h8000_0000;

  // LFSR helpers
  function [GB_LFSR_W-1:0] lfsr_step;
    input [GB_LFSR_W-1:0] state;
    input [GB_LFSR_W-1:0] taps;
    begin
      lfsr_step = {state[GB_LFSR_W-2:0], ^(state & taps)};
    end
  endfunction

  function [GB_CHIP_W-1:0] chip_add;
    input [GB_CHIP_W-1:0] index;
    input [GB_CHIP_W-1:0] offset;
    reg [GB_CHIP_W:0] sum;
    begin
      sum = {1'b0, index} + {1'b0, offset};
      chip_add = (sum >= CODE_LEN[GB_CHIP_W:0]) ? sum[GB_CHIP_W-1:0] - CODE_LEN[GB_CHIP_W-1:0] :
          sum[GB_CHIP_W-1:0];
    end
  endfunction

  // Rate, offset and grid spacing
  reg [GB_NCO_W-1:0] trk_offset;
  reg [GB_CODE_FRAC_W-1:0] trk_delta;
  // read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  reg trk_delta_over;
  // verilator lint_on UNUSEDSIGNAL
  wire [DELTA_W-1:0] trk_delta_full = reg_spacing * reg_code_fcw;
  wire [GB_NCO_W-1:0] trk_rate = reg_code_fcw + trk_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_offset <= {GB_NCO_W{1'b0}};
      trk_delta <= {GB_CODE_FRAC_W{1'b0}};
      trk_delta_over <= 1'b0;
    end else if (reg_srst) begin
      trk_offset <= {GB_NCO_W{1'b0}};
      trk_delta <= {GB_CODE_FRAC_W{1'b0}};
      trk_delta_over <= 1'b0;
    end else begin
      if (loop_code_valid) trk_offset <= loop_code_offset;
      trk_delta <= seq_half_chip ? HALF_CHIP : trk_delta_full[GB_CODE_FRAC_W-1:0];
      trk_delta_over <= ~seq_half_chip & (|trk_delta_full[DELTA_W-1:GB_CODE_FRAC_W]);
    end
  end

  // Code NCO next phase
  reg [GB_CHIP_W-1:0] trk_chip;
  reg [GB_CODE_FRAC_W-1:0] trk_frac;
  reg trk_early_carry;
  reg trk_late_carry;
  wire [GB_CODE_FRAC_W-1:0] trk_slew_frac_word =
      seq_slew_valid ? {seq_slew_frac, {(GB_CODE_FRAC_W - GB_SLEW_FRAC_W) {1'b0}}} :
      {GB_CODE_FRAC_W{1'b0}};
  wire [GB_CODE_FRAC_W+1:0] trk_frac_sum =
      {2'b00, trk_frac} + {2'b00, trk_rate} + {2'b00, trk_slew_frac_word};
  wire [GB_CODE_FRAC_W-1:0] trk_frac_next = trk_frac_sum[GB_CODE_FRAC_W-1:0];
  wire [1:0] trk_carry = trk_frac_sum[GB_CODE_FRAC_W+1:GB_CODE_FRAC_W];
  wire [STEP_W-1:0] trk_slew_step =
      seq_slew_valid ? {{(STEP_W - SLEW_W) {seq_slew_chips[SLEW_W-1]}}, seq_slew_chips} :
      {STEP_W{1'b0}};
  wire [STEP_W-1:0] trk_advance = trk_slew_step + {{(STEP_W - 2) {1'b0}}, trk_carry};
  wire [STEP_W-1:0] trk_target = {{(STEP_W - GB_CHIP_W) {1'b0}}, trk_chip} + trk_advance;
  reg [GB_CHIP_W-1:0] trk_chip_next;
  reg [GB_EPOCH_W-1:0] trk_epoch_next;

  // Epoch count in three copies. The vote is written back to every copy each
  // cycle, so one upset lasts one cycle and never reaches the outputs.
  reg [GB_EPOCH_W-1:0] trk_epoch0;
  reg [GB_EPOCH_W-1:0] trk_epoch1;
  reg [GB_EPOCH_W-1:0] trk_epoch2;
  wire [GB_EPOCH_W-1:0] trk_epoch = (trk_epoch0 & trk_epoch1) | (trk_epoch0 & trk_epoch2) |
      (trk_epoch1 & trk_epoch2);

  always @(*) begin
    if (!trk_target[STEP_W-1] && (trk_target >= CODE_LEN2)) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] - CODE_LEN2[GB_CHIP_W-1:0];
      trk_epoch_next = trk_epoch + 32'd2;
    end else if (!trk_target[STEP_W-1] && (trk_target >= CODE_LEN)) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] - CODE_LEN[GB_CHIP_W-1:0];
      trk_epoch_next = trk_epoch + 32'd1;
    end else if (!trk_target[STEP_W-1]) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0];
      trk_epoch_next = trk_epoch;
    end else if ($signed(trk_target) >= -$signed(CODE_LEN)) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] + CODE_LEN[GB_CHIP_W-1:0];
      trk_epoch_next = trk_epoch - 32'd1;
    end else begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] + CODE_LEN2[GB_CHIP_W-1:0];
      trk_epoch_next = trk_epoch - 32'd2;
    end
  end

  // Grid crossings
  wire [GB_CODE_FRAC_W:0] trk_early_sum = {1'b0, trk_frac_next} + {1'b0, trk_delta};
  wire trk_early_carry_next = trk_early_sum[GB_CODE_FRAC_W];
  wire trk_late_carry_next = (trk_frac_next >= trk_delta);
  wire [STEP_W-1:0] trk_early_move = trk_advance + {{(STEP_W - 1) {1'b0}}, trk_early_carry_next} -
      {{(STEP_W - 1) {1'b0}}, trk_early_carry};
  wire [STEP_W-1:0] trk_late_move = trk_advance + {{(STEP_W - 1) {1'b0}}, trk_late_carry_next} -
      {{(STEP_W - 1) {1'b0}}, trk_late_carry};
  wire trk_prompt_cross = |trk_advance;
  wire trk_early_cross = |trk_early_move;
  wire trk_late_cross = |trk_late_move;

  reg trk_early_stb_q;
  reg trk_prompt_stb_q;
  reg trk_late_stb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_chip <= {GB_CHIP_W{1'b0}};
      trk_frac <= {GB_CODE_FRAC_W{1'b0}};
      trk_epoch0 <= {GB_EPOCH_W{1'b0}};
      trk_epoch1 <= {GB_EPOCH_W{1'b0}};
      trk_epoch2 <= {GB_EPOCH_W{1'b0}};
      trk_early_carry <= 1'b0;
      trk_late_carry <= 1'b1;
      trk_early_stb_q <= 1'b0;
      trk_prompt_stb_q <= 1'b0;
      trk_late_stb_q <= 1'b0;
    end else if (reg_srst) begin
      trk_chip <= {GB_CHIP_W{1'b0}};
      trk_frac <= {GB_CODE_FRAC_W{1'b0}};
      trk_epoch0 <= {GB_EPOCH_W{1'b0}};
      trk_epoch1 <= {GB_EPOCH_W{1'b0}};
      trk_epoch2 <= {GB_EPOCH_W{1'b0}};
      trk_early_carry <= 1'b0;
      trk_late_carry <= 1'b1;
      trk_early_stb_q <= 1'b0;
      trk_prompt_stb_q <= 1'b0;
      trk_late_stb_q <= 1'b0;
    end else begin
      trk_chip <= trk_chip_next;
      trk_frac <= trk_frac_next;
      trk_epoch0 <= trk_epoch_next;
      trk_epoch1 <= trk_epoch_next;
      trk_epoch2 <= trk_epoch_next;
      trk_early_carry <= trk_early_carry_next;
      trk_late_carry <= trk_late_carry_next;
      trk_early_stb_q <= trk_early_cross;
      trk_prompt_stb_q <= trk_prompt_cross;
      trk_late_stb_q <= trk_late_cross;
    end
  end

  assign trk_early_stb  = trk_early_stb_q;
  assign trk_prompt_stb = trk_prompt_stb_q;
  assign trk_late_stb   = trk_late_stb_q;
  assign trk_code_chip  = trk_chip;
  assign trk_code_frac  = trk_frac;
  assign trk_code_epoch = trk_epoch;

  // Tracking generator, held at prompt index plus two
  reg [GB_LFSR_W-1:0] trk_gen1;
  reg [GB_LFSR_W-1:0] trk_gen2;
  reg [GB_CHIP_W-1:0] trk_gen_index;
  reg [2:0] trk_window;
  reg [1:0] trk_gen_fill;
  reg [GB_LFSR_W-1:0] trk_run1[0:FAST_STEPS];
  reg [GB_LFSR_W-1:0] trk_run2[0:FAST_STEPS];
  reg [FAST_STEPS-1:0] trk_run_bits;
  integer step;

  always @(*) begin
    trk_run1[0] = trk_gen1;
    trk_run2[0] = trk_gen2;
    for (step = 0; step < FAST_STEPS; step = step + 1) begin
      trk_run_bits[step] = trk_run1[step][GB_LFSR_W-1] ^ trk_run2[step][GB_LFSR_W-1];
      trk_run1[step+1]   = lfsr_step(trk_run1[step], reg_g1_taps);
      trk_run2[step+1]   = lfsr_step(trk_run2[step], reg_g2_taps);
    end
  end

  wire [GB_CHIP_W-1:0] trk_gen_goal = chip_add(trk_chip, AHEAD[GB_CHIP_W-1:0]);
  wire [GB_CHIP_W-1:0] trk_gen_gap = chip_add(
      trk_gen_goal, CODE_LEN[GB_CHIP_W-1:0] - trk_gen_index
  );
  wire [GB_CHIP_W:0] trk_gen_room = {1'b0, CODE_LEN[GB_CHIP_W-1:0]} - {1'b0, trk_gen_index};
  wire trk_gen_filled = (trk_gen_fill == 2'd3);
  wire trk_gen_sync = (trk_gen_gap == {GB_CHIP_W{1'b0}}) && trk_gen_filled && !seq_slew_valid;
  reg [2:0] trk_gen_steps;

  always @(*) begin
    if (trk_gen_sync) trk_gen_steps = {2'b00, trk_carry[0]};
    else if (trk_gen_gap == {GB_CHIP_W{1'b0}}) trk_gen_steps = trk_gen_filled ? 3'd0 : 3'd1;
    else begin
      trk_gen_steps = 3'd4;
      if (trk_gen_gap < 10'd4) trk_gen_steps = trk_gen_gap[2:0];
      if (trk_gen_room < {8'd0, trk_gen_steps}) trk_gen_steps = trk_gen_room[2:0];
    end
  end

  wire [5:0] trk_gen_seq = {trk_run_bits, trk_window[2:1]};
  reg [GB_LFSR_W-1:0] trk_gen_jump1;
  reg [GB_LFSR_W-1:0] trk_gen_jump2;
  reg [2:0] trk_gen_window;

  // steps never exceed FAST_STEPS
  always @(*) begin
    case (trk_gen_steps)
      3'd1: begin
        trk_gen_jump1  = trk_run1[1];
        trk_gen_jump2  = trk_run2[1];
        trk_gen_window = trk_gen_seq[2:0];
      end
      3'd2: begin
        trk_gen_jump1  = trk_run1[2];
        trk_gen_jump2  = trk_run2[2];
        trk_gen_window = trk_gen_seq[3:1];
      end
      3'd3: begin
        trk_gen_jump1  = trk_run1[3];
        trk_gen_jump2  = trk_run2[3];
        trk_gen_window = trk_gen_seq[4:2];
      end
      default: begin
        trk_gen_jump1  = trk_run1[FAST_STEPS];
        trk_gen_jump2  = trk_run2[FAST_STEPS];
        trk_gen_window = trk_gen_seq[5:3];
      end
    endcase
  end
  wire [GB_CHIP_W:0] trk_gen_landing = {1'b0, trk_gen_index} + {8'd0, trk_gen_steps};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_gen1 <= LFSR_RST;
      trk_gen2 <= LFSR_RST;
      trk_gen_index <= {GB_CHIP_W{1'b0}};
      trk_window <= 3'd0;
      trk_gen_fill <= 2'd0;
    end else if (reg_srst) begin
      trk_gen1 <= reg_g1_init;
      trk_gen2 <= reg_g2_init;
      trk_gen_index <= {GB_CHIP_W{1'b0}};
      trk_window <= 3'd0;
      trk_gen_fill <= 2'd0;
    end else if (trk_gen_steps != 3'd0) begin
      trk_window <= trk_gen_window;
      if (!trk_gen_filled) trk_gen_fill <= trk_gen_fill + 2'd1;
      if (trk_gen_landing == {1'b0, CODE_LEN[GB_CHIP_W-1:0]}) begin
        trk_gen1 <= reg_g1_init;
        trk_gen2 <= reg_g2_init;
        trk_gen_index <= {GB_CHIP_W{1'b0}};
      end else begin
        trk_gen1 <= trk_gen_jump1;
        trk_gen2 <= trk_gen_jump2;
        trk_gen_index <= trk_gen_landing[GB_CHIP_W-1:0];
      end
    end
  end

  // Code bits of the chips that start at the next edge
  wire trk_next_after = trk_gen_sync && trk_carry[0];
  wire trk_code_plus = trk_next_after ? trk_run_bits[0] : trk_window[2];
  wire trk_code_here = trk_next_after ? trk_window[2] : trk_window[1];
  wire trk_code_minus = trk_next_after ? trk_window[1] : trk_window[0];
  wire trk_early_bit = trk_gen_sync & (trk_early_carry_next ? trk_code_plus : trk_code_here);
  wire trk_prompt_bit = trk_gen_sync & trk_code_here;
  wire trk_late_bit = trk_gen_sync & (trk_late_carry_next ? trk_code_here : trk_code_minus);
  wire [GB_CHIP_W-1:0] trk_early_index = trk_early_carry_next ? chip_add(
      trk_chip_next, 10'd1
  ) : trk_chip_next;
  wire [GB_CHIP_W-1:0] trk_late_index = trk_late_carry_next ? trk_chip_next : chip_add(
      trk_chip_next, LAST_CHIP
  );

  // Chip in progress on each grid, then a delay line to its AGC code
  reg [INFO_W*GRIDS-1:0] trk_current;
  reg [INFO_W*GRIDS-1:0] trk_delay[0:DELAY-1];
  wire [GRIDS-1:0] trk_cross = {trk_late_cross, trk_prompt_cross, trk_early_cross};
  wire [INFO_W*GRIDS-1:0] trk_starting = {
    trk_late_bit, trk_late_index, trk_prompt_bit, trk_chip_next, trk_early_bit, trk_early_index
  };
  integer grid;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_current <= {(INFO_W * GRIDS) {1'b0}};
      for (stage = 0; stage < DELAY; stage = stage + 1)
      trk_delay[stage] <= {(INFO_W * GRIDS) {1'b0}};
    end else if (reg_srst) begin
      trk_current <= {(INFO_W * GRIDS) {1'b0}};
      for (stage = 0; stage < DELAY; stage = stage + 1)
      trk_delay[stage] <= {(INFO_W * GRIDS) {1'b0}};
    end else begin
      for (grid = 0; grid < GRIDS; grid = grid + 1)
      if (trk_cross[grid]) trk_current[grid*INFO_W+:INFO_W] <= trk_starting[grid*INFO_W+:INFO_W];
      trk_delay[0] <= trk_current;
      for (stage = 1; stage < DELAY; stage = stage + 1) trk_delay[stage] <= trk_delay[stage-1];
    end
  end

  wire [INFO_W*GRIDS-1:0] trk_ended = trk_delay[DELAY-1];

  assign trk_early_chip  = trk_ended[0+:GB_CHIP_W];
  assign trk_early_code  = trk_ended[GB_CHIP_W];
  assign trk_prompt_chip = trk_ended[INFO_W+:GB_CHIP_W];
  assign trk_prompt_code = trk_ended[INFO_W+GB_CHIP_W];
  assign trk_late_chip   = trk_ended[2*INFO_W+:GB_CHIP_W];
  assign trk_late_code   = trk_ended[2*INFO_W+GB_CHIP_W];

  // Search code load from the second generator
  reg [GB_LFSR_W-1:0] trk_load1;
  reg [GB_LFSR_W-1:0] trk_load2;
  reg [GB_CHIP_W-1:0] trk_load_index;
  reg [GB_CHIP_W-1:0] trk_load_start;
  reg trk_load_seek;
  reg [LOAD_W-1:0] trk_load_left;
  reg trk_code_valid_q;
  reg trk_code_bit_q;
  reg [GB_LFSR_W-1:0] trk_seek1[0:FAST_STEPS];
  reg [GB_LFSR_W-1:0] trk_seek2[0:FAST_STEPS];

  always @(*) begin
    trk_seek1[0] = trk_load1;
    trk_seek2[0] = trk_load2;
    for (step = 0; step < FAST_STEPS; step = step + 1) begin
      trk_seek1[step+1] = lfsr_step(trk_seek1[step], reg_g1_taps);
      trk_seek2[step+1] = lfsr_step(trk_seek2[step], reg_g2_taps);
    end
  end

  wire [GB_CHIP_W-1:0] trk_load_gap = trk_load_start - trk_load_index;
  wire [2:0] trk_load_steps = (trk_load_gap < 10'd4) ? trk_load_gap[2:0] : 3'd4;
  wire trk_load_output = !trk_load_seek && (trk_load_left != {LOAD_W{1'b0}});
  reg [GB_LFSR_W-1:0] trk_load_jump1;
  reg [GB_LFSR_W-1:0] trk_load_jump2;

  always @(*) begin
    case (trk_load_steps)
      3'd1: begin
        trk_load_jump1 = trk_seek1[1];
        trk_load_jump2 = trk_seek2[1];
      end
      3'd2: begin
        trk_load_jump1 = trk_seek1[2];
        trk_load_jump2 = trk_seek2[2];
      end
      3'd3: begin
        trk_load_jump1 = trk_seek1[3];
        trk_load_jump2 = trk_seek2[3];
      end
      default: begin
        trk_load_jump1 = trk_seek1[FAST_STEPS];
        trk_load_jump2 = trk_seek2[FAST_STEPS];
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_load1 <= LFSR_RST;
      trk_load2 <= LFSR_RST;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_load_start <= {GB_CHIP_W{1'b0}};
      trk_load_seek <= 1'b0;
      trk_load_left <= {LOAD_W{1'b0}};
      trk_code_valid_q <= 1'b0;
      trk_code_bit_q <= 1'b0;
    end else if (reg_srst) begin
      trk_load1 <= reg_g1_init;
      trk_load2 <= reg_g2_init;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_load_start <= {GB_CHIP_W{1'b0}};
      trk_load_seek <= 1'b0;
      trk_load_left <= {LOAD_W{1'b0}};
      trk_code_valid_q <= 1'b0;
      trk_code_bit_q <= 1'b0;
    end else if (srch_code_req) begin
      trk_load1 <= reg_g1_init;
      trk_load2 <= reg_g2_init;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_load_start <= srch_code_start;
      trk_load_seek <= 1'b1;
      trk_load_left <= LOAD_LEN;
      trk_code_valid_q <= 1'b0;
    end else if (trk_load_seek) begin
      trk_code_valid_q <= 1'b0;
      if (trk_load_steps == 3'd0) trk_load_seek <= 1'b0;
      else begin
        trk_load1 <= trk_load_jump1;
        trk_load2 <= trk_load_jump2;
        trk_load_index <= trk_load_index + {7'd0, trk_load_steps};
      end
    end else begin
      trk_code_valid_q <= trk_load_output;
      if (trk_load_output) begin
        trk_code_bit_q <= trk_load1[GB_LFSR_W-1] ^ trk_load2[GB_LFSR_W-1];
        trk_load_left  <= trk_load_left - 1'b1;
        if (trk_load_index == LAST_CHIP) begin
          trk_load1 <= reg_g1_init;
          trk_load2 <= reg_g2_init;
          trk_load_index <= {GB_CHIP_W{1'b0}};
        end else begin
          trk_load1 <= trk_seek1[1];
          trk_load2 <= trk_seek2[1];
          trk_load_index <= trk_load_index + 10'd1;
        end
      end
    end
  end

  assign trk_code_valid = trk_code_valid_q;
  assign trk_code_bit   = trk_code_bit_q;

endmodule
