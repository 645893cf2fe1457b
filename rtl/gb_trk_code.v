// Code NCO and code generators of one tracking channel. The NCO sets the
// prompt chip grid, and the early and late grids sit delta ahead of and
// behind it, so all three strobes come from the same phase. A tracking
// generator sits one chip behind the prompt index and reads four chips ahead,
// and each grid's chip index and code bit ride a fixed delay line to meet its
// AGC code. A replay generator plays the code from a given chip for the
// search, and between loads it runs ahead to the index of a pending slew,
// which then takes effect and hands its state to the tracking generator.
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
    input wire seq_abort,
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
  localparam FAST_STEPS = 4;
  localparam DELAY = 6;
  localparam INFO_W = GB_CHIP_W + 1;
  localparam GRIDS = 3;
  localparam LOAD_W = 9;
  localparam [LOAD_W-1:0] LOAD_LEN = 9'd256;
  localparam [LOAD_W-1:0] SLEW_DELAY = 9'd352;
  localparam [GB_CODE_FRAC_W-1:0] HALF_CHIP = 32'h8000_0000;

  // LFSR helpers
  function [GB_LFSR_W-1:0] lfsr_step;
    input [GB_LFSR_W-1:0] state;
    input [GB_LFSR_W-1:0] taps;
    begin
      lfsr_step = {state[GB_LFSR_W-2:0], ^(state & taps)};
    end
  endfunction

  // slew less one chip, modulo the code length
  function [GB_CHIP_W-1:0] slew_offset;
    input [SLEW_W-1:0] chips;
    reg [SLEW_W:0] less;
    begin
      less = {chips[SLEW_W-1], chips} - 12'd1;
      if (!less[SLEW_W]) slew_offset = less[GB_CHIP_W-1:0];
      else if ($signed(less) >= -12'sd1023)
        slew_offset = less[GB_CHIP_W-1:0] + CODE_LEN[GB_CHIP_W-1:0];
      else slew_offset = less[GB_CHIP_W-1:0] + CODE_LEN2[GB_CHIP_W-1:0];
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
  // The spacing product is made in two halves of the rate, each with a
  // register of its own, and the halves are added ahead of the choice.
  reg [DELTA_W-17:0] trk_delta_low;
  reg [DELTA_W-17:0] trk_delta_high;
  wire [DELTA_W-1:0] trk_delta_full = {trk_delta_high, 16'd0} + {16'd0, trk_delta_low};
  wire [GB_NCO_W-1:0] trk_rate = reg_code_fcw + trk_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_offset <= {GB_NCO_W{1'b0}};
      trk_delta_low <= {(DELTA_W - 16) {1'b0}};
      trk_delta_high <= {(DELTA_W - 16) {1'b0}};
      trk_delta <= {GB_CODE_FRAC_W{1'b0}};
      trk_delta_over <= 1'b0;
    end else if (reg_srst) begin
      trk_offset <= {GB_NCO_W{1'b0}};
      trk_delta_low <= {(DELTA_W - 16) {1'b0}};
      trk_delta_high <= {(DELTA_W - 16) {1'b0}};
      trk_delta <= {GB_CODE_FRAC_W{1'b0}};
      trk_delta_over <= 1'b0;
    end else begin
      if (loop_code_valid) trk_offset <= loop_code_offset;
      trk_delta_low <= reg_spacing * reg_code_fcw[15:0];
      trk_delta_high <= reg_spacing * reg_code_fcw[31:16];
      trk_delta <= seq_half_chip ? HALF_CHIP : trk_delta_full[GB_CODE_FRAC_W-1:0];
      trk_delta_over <= ~seq_half_chip & (|trk_delta_full[DELTA_W-1:GB_CODE_FRAC_W]);
    end
  end

  // Slew in effect
  // A request of 0 chips with nothing pending goes to the NCO at once. Any
  // other request waits until the replay generator stands at its index, which
  // takes SLEW_DELAY cycles from the start of the alignment.
  reg trk_slew_pend;
  reg [SLEW_W-1:0] trk_slew_chips_q;
  reg [GB_CHIP_W-1:0] trk_slew_offset_q;
  reg [GB_SLEW_FRAC_W-1:0] trk_slew_frac_q;
  reg trk_align;
  reg [LOAD_W-1:0] trk_load_left;
  reg trk_abort_q;
  wire trk_slew_now = seq_slew_valid && (seq_slew_chips == {SLEW_W{1'b0}}) && !trk_slew_pend;
  wire trk_swap = trk_align && (trk_load_left == {{(LOAD_W - 1) {1'b0}}, 1'b1});

  // The first cycle of an abort turns a pending slew into one of 0 chips,
  // which still realigns but moves nothing. A handoff slew that is still
  // pending would otherwise land in the next search. The handoff's own
  // request comes in the first cycle of its abort and wins.
  wire trk_slew_cancel = seq_abort && !trk_abort_q && trk_slew_pend && !trk_swap && !seq_slew_valid;
  wire trk_slew_hold = (seq_slew_valid && !trk_slew_now) || trk_slew_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trk_abort_q <= 1'b0;
    else trk_abort_q <= seq_abort;
  end

  wire [GB_SLEW_FRAC_W-1:0] trk_slew_frac = trk_swap ? trk_slew_frac_q :
      trk_slew_now ? seq_slew_frac : {GB_SLEW_FRAC_W{1'b0}};

  // Code NCO next phase
  reg [GB_CHIP_W-1:0] trk_chip;
  reg [GB_CODE_FRAC_W-1:0] trk_frac;
  reg trk_early_carry;
  reg trk_late_carry;
  wire [GB_CODE_FRAC_W-1:0] trk_slew_frac_word = {
    trk_slew_frac, {(GB_CODE_FRAC_W - GB_SLEW_FRAC_W) {1'b0}}
  };
  wire [GB_CODE_FRAC_W+1:0] trk_frac_sum =
      {2'b00, trk_frac} + {2'b00, trk_rate} + {2'b00, trk_slew_frac_word};
  wire [GB_CODE_FRAC_W-1:0] trk_frac_next = trk_frac_sum[GB_CODE_FRAC_W-1:0];
  wire [1:0] trk_carry = trk_frac_sum[GB_CODE_FRAC_W+1:GB_CODE_FRAC_W];
  wire [STEP_W-1:0] trk_slew_step =
      trk_swap ? {{(STEP_W - SLEW_W) {trk_slew_chips_q[SLEW_W-1]}}, trk_slew_chips_q} :
      {STEP_W{1'b0}};
  wire [STEP_W-1:0] trk_advance = trk_slew_step + {{(STEP_W - 2) {1'b0}}, trk_carry};
  wire [STEP_W-1:0] trk_target = {{(STEP_W - GB_CHIP_W) {1'b0}}, trk_chip} + trk_advance;
  reg [GB_CHIP_W-1:0] trk_chip_next;
  reg [GB_EPOCH_W-1:0] trk_epoch_step;

  // Epoch count, voted
  wire [GB_EPOCH_W-1:0] trk_epoch;
  wire [GB_EPOCH_W-1:0] trk_epoch_next = reg_srst ? {GB_EPOCH_W{1'b0}} : trk_epoch_step;

  gb_vote_reg #(
      .W(GB_EPOCH_W)
  ) u_trk_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .next (trk_epoch_next),
      .q    (trk_epoch)
  );

  always @(*) begin
    if (!trk_target[STEP_W-1] && (trk_target >= CODE_LEN2)) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] - CODE_LEN2[GB_CHIP_W-1:0];
      trk_epoch_step = trk_epoch + 32'd2;
    end else if (!trk_target[STEP_W-1] && (trk_target >= CODE_LEN)) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] - CODE_LEN[GB_CHIP_W-1:0];
      trk_epoch_step = trk_epoch + 32'd1;
    end else if (!trk_target[STEP_W-1]) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0];
      trk_epoch_step = trk_epoch;
    end else if ($signed(trk_target) >= -$signed(CODE_LEN)) begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] + CODE_LEN[GB_CHIP_W-1:0];
      trk_epoch_step = trk_epoch - 32'd1;
    end else begin
      trk_chip_next  = trk_target[GB_CHIP_W-1:0] + CODE_LEN2[GB_CHIP_W-1:0];
      trk_epoch_step = trk_epoch - 32'd2;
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
  wire [GRIDS-1:0] trk_cross = {trk_late_cross, trk_prompt_cross, trk_early_cross};

  // Strobe hold-off
  // A crossing within three cycles of its grid's last strobe is held until
  // the fourth cycle, so a slew or a change of the spacing never gives a chip
  // of fewer than four samples. The held strobe starts the chip that the grid
  // is on by then.
  reg [GRIDS-1:0] trk_stb_q;
  reg [GRIDS-1:0] trk_stb_q1;
  reg [GRIDS-1:0] trk_stb_q2;
  reg [GRIDS-1:0] trk_stb_owed;
  wire [GRIDS-1:0] trk_stb_wait = trk_stb_q | trk_stb_q1 | trk_stb_q2;
  wire [GRIDS-1:0] trk_stb_due = trk_cross | trk_stb_owed;
  wire [GRIDS-1:0] trk_stb_next = trk_stb_due & ~trk_stb_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_chip <= {GB_CHIP_W{1'b0}};
      trk_frac <= {GB_CODE_FRAC_W{1'b0}};
      trk_early_carry <= 1'b0;
      trk_late_carry <= 1'b1;
      trk_stb_q <= {GRIDS{1'b0}};
      trk_stb_q1 <= {GRIDS{1'b0}};
      trk_stb_q2 <= {GRIDS{1'b0}};
      trk_stb_owed <= {GRIDS{1'b0}};
    end else if (reg_srst) begin
      trk_chip <= {GB_CHIP_W{1'b0}};
      trk_frac <= {GB_CODE_FRAC_W{1'b0}};
      trk_early_carry <= 1'b0;
      trk_late_carry <= 1'b1;
      trk_stb_q <= {GRIDS{1'b0}};
      trk_stb_q1 <= {GRIDS{1'b0}};
      trk_stb_q2 <= {GRIDS{1'b0}};
      trk_stb_owed <= {GRIDS{1'b0}};
    end else begin
      trk_chip <= trk_chip_next;
      trk_frac <= trk_frac_next;
      trk_early_carry <= trk_early_carry_next;
      trk_late_carry <= trk_late_carry_next;
      trk_stb_q <= trk_stb_next;
      trk_stb_q1 <= trk_stb_q;
      trk_stb_q2 <= trk_stb_q1;
      trk_stb_owed <= trk_stb_due & trk_stb_wait;
    end
  end

  assign trk_early_stb  = trk_stb_q[0];
  assign trk_prompt_stb = trk_stb_q[1];
  assign trk_late_stb   = trk_stb_q[2];
  assign trk_code_chip  = trk_chip;
  assign trk_code_frac  = trk_frac;
  assign trk_code_epoch = trk_epoch;

  // Tracking generator, one chip behind the prompt index
  // In the cycle of a slew the chain starts from the replay generator instead,
  // which stands one chip behind the slewed index.
  reg [GB_LFSR_W-1:0] trk_gen1;
  reg [GB_LFSR_W-1:0] trk_gen2;
  reg trk_gen_lock;
  reg [GB_LFSR_W-1:0] trk_load1;
  reg [GB_LFSR_W-1:0] trk_load2;
  reg [GB_CHIP_W-1:0] trk_load_index;
  wire [GB_CHIP_W-1:0] trk_gen_index = trk_swap ? trk_load_index : chip_add(trk_chip, LAST_CHIP);
  reg [GB_LFSR_W-1:0] trk_run1[0:FAST_STEPS];
  reg [GB_LFSR_W-1:0] trk_run2[0:FAST_STEPS];
  reg [FAST_STEPS:0] trk_run_bits;
  integer step;

  // Both chains reload after chip 1,022, which keeps the period at 1,023 chips
  // for any taps.
  always @(*) begin
    trk_run1[0] = trk_swap ? trk_load1 : trk_gen1;
    trk_run2[0] = trk_swap ? trk_load2 : trk_gen2;
    for (step = 0; step < FAST_STEPS; step = step + 1) begin
      trk_run1[step+1] = lfsr_step(trk_run1[step], reg_g1_taps);
      trk_run2[step+1] = lfsr_step(trk_run2[step], reg_g2_taps);
      if (trk_gen_index == LAST_CHIP - step[GB_CHIP_W-1:0]) begin
        trk_run1[step+1] = reg_g1_init;
        trk_run2[step+1] = reg_g2_init;
      end
    end
    for (step = 0; step <= FAST_STEPS; step = step + 1)
    trk_run_bits[step] = trk_run1[step][GB_LFSR_W-1] ^ trk_run2[step][GB_LFSR_W-1];
  end

  // the carry is never 3
  reg [GB_LFSR_W-1:0] trk_gen_jump1;
  reg [GB_LFSR_W-1:0] trk_gen_jump2;
  reg [2:0] trk_code_near;

  always @(*) begin
    case (trk_carry)
      2'd0: begin
        trk_gen_jump1 = trk_run1[0];
        trk_gen_jump2 = trk_run2[0];
        trk_code_near = trk_run_bits[2:0];
      end
      2'd1: begin
        trk_gen_jump1 = trk_run1[1];
        trk_gen_jump2 = trk_run2[1];
        trk_code_near = trk_run_bits[3:1];
      end
      default: begin
        trk_gen_jump1 = trk_run1[2];
        trk_gen_jump2 = trk_run2[2];
        trk_code_near = trk_run_bits[4:2];
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_gen1 <= LFSR_RST;
      trk_gen2 <= LFSR_RST;
      trk_gen_lock <= 1'b0;
    end else if (reg_srst) begin
      trk_gen1 <= reg_g1_init;
      trk_gen2 <= reg_g2_init;
      trk_gen_lock <= 1'b0;
    end else begin
      trk_gen1 <= trk_gen_jump1;
      trk_gen2 <= trk_gen_jump2;
      if (trk_swap) trk_gen_lock <= 1'b1;
    end
  end

  // Code bits of the chips that start at the next edge
  wire trk_code_ok = trk_gen_lock || trk_swap;
  wire trk_early_bit = trk_code_ok & (trk_early_carry_next ? trk_code_near[2] : trk_code_near[1]);
  wire trk_prompt_bit = trk_code_ok & trk_code_near[1];
  wire trk_late_bit = trk_code_ok & (trk_late_carry_next ? trk_code_near[1] : trk_code_near[0]);
  wire [GB_CHIP_W-1:0] trk_early_index = trk_early_carry_next ? chip_add(
      trk_chip_next, 10'd1
  ) : trk_chip_next;
  wire [GB_CHIP_W-1:0] trk_late_index = trk_late_carry_next ? trk_chip_next : chip_add(
      trk_chip_next, LAST_CHIP
  );

  // Chip in progress on each grid, then a delay line to its AGC code
  reg [INFO_W*GRIDS-1:0] trk_current;
  reg [INFO_W*GRIDS-1:0] trk_delay[0:DELAY-1];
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
      if (trk_stb_next[grid]) trk_current[grid*INFO_W+:INFO_W] <= trk_starting[grid*INFO_W+:INFO_W];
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

  // Replay generator for the search's loads and the slew alignment
  reg [GB_CHIP_W-1:0] trk_load_start;
  reg trk_load_seek;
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
      if (trk_load_index == LAST_CHIP - step[GB_CHIP_W-1:0]) begin
        trk_seek1[step+1] = reg_g1_init;
        trk_seek2[step+1] = reg_g2_init;
      end
    end
  end

  // Alignment goal, one chip behind the slewed prompt index. The offset is
  // registered with the slew request.
  wire [GB_CHIP_W-1:0] trk_align_goal = chip_add(trk_chip, trk_slew_offset_q);
  wire [GB_CHIP_W-1:0] trk_align_gap = chip_add(
      trk_align_goal, CODE_LEN[GB_CHIP_W-1:0] - trk_load_index
  );

  // Steps this cycle, never more than FAST_STEPS
  // Once the gap is closed the alignment follows the NCO's carry, which is
  // at most 1 while a slew is pending.
  wire [GB_CHIP_W-1:0] trk_load_gap = trk_load_start - trk_load_index;
  reg [2:0] trk_load_steps;

  always @(*) begin
    if (trk_align) begin
      if (trk_align_gap > 10'd3) trk_load_steps = 3'd4;
      else trk_load_steps = trk_align_gap[2:0] + {1'b0, trk_carry};
    end else if (trk_load_gap < 10'd4) trk_load_steps = trk_load_gap[2:0];
    else trk_load_steps = 3'd4;
  end

  wire [GB_CHIP_W:0] trk_load_landing = {1'b0, trk_load_index} + {8'd0, trk_load_steps};
  wire [GB_CHIP_W:0] trk_load_wrapped = trk_load_landing - {1'b0, CODE_LEN[GB_CHIP_W-1:0]};
  wire trk_load_output = !trk_load_seek && !trk_align && (trk_load_left != {LOAD_W{1'b0}});
  wire trk_load_busy = trk_load_seek || trk_load_output;
  wire trk_load_last = trk_load_output && (trk_load_left == {{(LOAD_W - 1) {1'b0}}, 1'b1});
  wire trk_align_start = trk_slew_hold && !trk_load_busy;
  wire trk_align_after = trk_load_last && (trk_slew_pend || trk_slew_hold);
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
      3'd4: begin
        trk_load_jump1 = trk_seek1[FAST_STEPS];
        trk_load_jump2 = trk_seek2[FAST_STEPS];
      end
      default: begin
        trk_load_jump1 = trk_load1;
        trk_load_jump2 = trk_load2;
      end
    endcase
  end

  // A reset leaves a slew of 0 chips pending, which aligns the tracking
  // generator for the first time.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_load1 <= LFSR_RST;
      trk_load2 <= LFSR_RST;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_load_start <= {GB_CHIP_W{1'b0}};
      trk_load_seek <= 1'b0;
      trk_align <= 1'b1;
      trk_load_left <= SLEW_DELAY;
      trk_code_valid_q <= 1'b0;
      trk_code_bit_q <= 1'b0;
    end else if (reg_srst) begin
      trk_load1 <= reg_g1_init;
      trk_load2 <= reg_g2_init;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_load_start <= {GB_CHIP_W{1'b0}};
      trk_load_seek <= 1'b0;
      trk_align <= 1'b1;
      trk_load_left <= SLEW_DELAY;
      trk_code_valid_q <= 1'b0;
      trk_code_bit_q <= 1'b0;
    end else if (srch_code_req) begin
      trk_load1 <= reg_g1_init;
      trk_load2 <= reg_g2_init;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_load_start <= srch_code_start;
      trk_load_seek <= 1'b1;
      trk_align <= 1'b0;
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
    end else if (trk_align_start) begin
      trk_code_valid_q <= 1'b0;
      trk_load1 <= reg_g1_init;
      trk_load2 <= reg_g2_init;
      trk_load_index <= {GB_CHIP_W{1'b0}};
      trk_align <= 1'b1;
      trk_load_left <= SLEW_DELAY;
    end else if (trk_align) begin
      trk_code_valid_q <= 1'b0;
      trk_load1 <= trk_load_jump1;
      trk_load2 <= trk_load_jump2;
      trk_load_index <= trk_load_wrapped[GB_CHIP_W] ? trk_load_landing[GB_CHIP_W-1:0] :
          trk_load_wrapped[GB_CHIP_W-1:0];
      trk_load_left <= trk_load_left - 1'b1;
      if (trk_swap) trk_align <= 1'b0;
    end else begin
      trk_code_valid_q <= trk_load_output;
      if (trk_load_output) begin
        trk_code_bit_q <= trk_load1[GB_LFSR_W-1] ^ trk_load2[GB_LFSR_W-1];
        trk_load_left  <= trk_load_left - 1'b1;
        if (trk_align_after) begin
          trk_load1 <= reg_g1_init;
          trk_load2 <= reg_g2_init;
          trk_load_index <= {GB_CHIP_W{1'b0}};
          trk_align <= 1'b1;
          trk_load_left <= SLEW_DELAY;
        end else if (trk_load_index == LAST_CHIP) begin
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

  // Pending slew
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_slew_pend <= 1'b1;
      trk_slew_chips_q <= {SLEW_W{1'b0}};
      trk_slew_offset_q <= LAST_CHIP;
      trk_slew_frac_q <= {GB_SLEW_FRAC_W{1'b0}};
    end else if (reg_srst) begin
      trk_slew_pend <= 1'b1;
      trk_slew_chips_q <= {SLEW_W{1'b0}};
      trk_slew_offset_q <= LAST_CHIP;
      trk_slew_frac_q <= {GB_SLEW_FRAC_W{1'b0}};
    end else if (trk_slew_cancel) begin
      trk_slew_chips_q  <= {SLEW_W{1'b0}};
      trk_slew_offset_q <= LAST_CHIP;
      trk_slew_frac_q   <= {GB_SLEW_FRAC_W{1'b0}};
    end else if (trk_slew_hold) begin
      trk_slew_pend <= 1'b1;
      trk_slew_chips_q <= seq_slew_chips;
      trk_slew_offset_q <= slew_offset(seq_slew_chips);
      trk_slew_frac_q <= seq_slew_frac;
    end else if (trk_swap) trk_slew_pend <= 1'b0;
  end

  assign trk_code_valid = trk_code_valid_q;
  assign trk_code_bit   = trk_code_bit_q;

endmodule
