// Per-channel tracking correlators. The code NCO and generators in
// gb_trk_code give the chip strobes to the DDC and, a fixed delay later,
// each grid's chip index and code bit to meet its AGC code. Here the three
// correlators despread those chips and close their sums on the code index of
// the symbol's last chip. Until symbol sync locks, the early and late sums are
// also closed half a symbol into each dump, so that at least one half of a
// symbol is free of the data transition.
module gb_trk_chan (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire [31:0] reg_code_fcw,
    input wire [9:0] reg_g1_taps,
    input wire [9:0] reg_g2_taps,
    input wire [9:0] reg_g1_init,
    input wire [9:0] reg_g2_init,
    input wire [4:0] reg_spacing,
    input wire [9:0] reg_dump_len,
    input wire seq_half_chip,
    input wire loop_code_valid,
    input wire [31:0] loop_code_offset,
    input wire seq_slew_valid,
    input wire [10:0] seq_slew_chips,
    input wire [7:0] seq_slew_frac,
    input wire seq_abort,
    input wire sym_boundary,
    input wire sym_lock,
    input wire [14:0] reg_sf,
    input wire agc_early_valid,
    input wire [3:0] agc_early_i,
    input wire [3:0] agc_early_q,
    input wire agc_prompt_valid,
    input wire [3:0] agc_prompt_i,
    input wire [3:0] agc_prompt_q,
    input wire agc_late_valid,
    input wire [3:0] agc_late_i,
    input wire [3:0] agc_late_q,
    input wire srch_code_req,
    input wire [9:0] srch_code_start,
    output wire trk_early_stb,
    output wire trk_prompt_stb,
    output wire trk_late_stb,
    output wire trk_chip_valid,
    output wire [3:0] trk_chip_i,
    output wire [3:0] trk_chip_q,
    output wire [9:0] trk_chip_index,
    output wire trk_code_valid,
    output wire trk_code_bit,
    output wire trk_desp_valid,
    output wire [4:0] trk_desp_i,
    output wire [4:0] trk_desp_q,
    output wire trk_dump_valid,
    output wire trk_dump_half,
    output wire [23:0] trk_early_i,
    output wire [23:0] trk_early_q,
    output wire [23:0] trk_prompt_i,
    output wire [23:0] trk_prompt_q,
    output wire [23:0] trk_late_i,
    output wire [23:0] trk_late_q,
    output wire [9:0] trk_code_chip,
    output wire [31:0] trk_code_frac,
    output wire [31:0] trk_code_epoch
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [GB_CHIP_W:0] CODE_LEN = 11'd1023;
  localparam signed [GB_CORR_W:0] CORR_MAX = 25'sd8388607;
  localparam signed [GB_CORR_W:0] CORR_MIN = -25'sd8388608;
  localparam COUNT_W = GB_SF_W - 1;
  localparam [COUNT_W-1:0] HALF_MIN = 14'd6;
  localparam [COUNT_W-1:0] HALF_MAX = 14'd15345;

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

  function [GB_DESP_W-1:0] despread;
    input [GB_LVL_W-1:0] code;
    input chip_bit;
    reg [GB_DESP_W-1:0] level;
    begin
      level = {code, 1'b1};
      despread = chip_bit ? -level : level;
    end
  endfunction

  function [GB_CORR_W-1:0] corr_join;
    input [GB_CORR_W-1:0] first;
    input [GB_CORR_W-1:0] second;
    reg signed [GB_CORR_W:0] wide;
    begin
      wide = $signed({first[GB_CORR_W-1], first}) + $signed({second[GB_CORR_W-1], second});
      if (wide > CORR_MAX) corr_join = CORR_MAX[GB_CORR_W-1:0];
      else if (wide < CORR_MIN) corr_join = CORR_MIN[GB_CORR_W-1:0];
      else corr_join = wide[GB_CORR_W-1:0];
    end
  endfunction

  function [GB_CORR_W-1:0] corr_add;
    input [GB_CORR_W-1:0] sum;
    input [GB_DESP_W-1:0] value;
    reg signed [GB_CORR_W:0] wide;
    begin
      wide = $signed({sum[GB_CORR_W-1], sum}) +
          $signed({{(GB_CORR_W + 1 - GB_DESP_W) {value[GB_DESP_W-1]}}, value});
      if (wide > CORR_MAX) corr_add = CORR_MAX[GB_CORR_W-1:0];
      else if (wide < CORR_MIN) corr_add = CORR_MIN[GB_CORR_W-1:0];
      else corr_add = wide[GB_CORR_W-1:0];
    end
  endfunction

  function [GB_CORR_W:0] magnitude;
    input [GB_CORR_W-1:0] value;
    begin
      magnitude = value[GB_CORR_W-1] ? {1'b0, -value} : {1'b0, value};
    end
  endfunction

  // Code NCO, generators and chip delay line
  wire [GB_CHIP_W-1:0] trk_early_chip;
  wire trk_early_code;
  wire [GB_CHIP_W-1:0] trk_prompt_chip;
  wire trk_prompt_code;
  wire [GB_CHIP_W-1:0] trk_late_chip;
  wire trk_late_code;

  gb_trk_code u_code (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .reg_code_fcw(reg_code_fcw),
      .reg_g1_taps(reg_g1_taps),
      .reg_g2_taps(reg_g2_taps),
      .reg_g1_init(reg_g1_init),
      .reg_g2_init(reg_g2_init),
      .reg_spacing(reg_spacing),
      .seq_half_chip(seq_half_chip),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(seq_slew_chips),
      .seq_slew_frac(seq_slew_frac),
      .seq_abort(seq_abort),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .trk_early_stb(trk_early_stb),
      .trk_prompt_stb(trk_prompt_stb),
      .trk_late_stb(trk_late_stb),
      .trk_early_chip(trk_early_chip),
      .trk_early_code(trk_early_code),
      .trk_prompt_chip(trk_prompt_chip),
      .trk_prompt_code(trk_prompt_code),
      .trk_late_chip(trk_late_chip),
      .trk_late_code(trk_late_code),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .trk_code_epoch(trk_code_epoch)
  );

  wire [GB_DESP_W-1:0] trk_early_di = despread(agc_early_i, trk_early_code);
  wire [GB_DESP_W-1:0] trk_early_dq = despread(agc_early_q, trk_early_code);
  wire [GB_DESP_W-1:0] trk_prompt_di = despread(agc_prompt_i, trk_prompt_code);
  wire [GB_DESP_W-1:0] trk_prompt_dq = despread(agc_prompt_q, trk_prompt_code);
  wire [GB_DESP_W-1:0] trk_late_di = despread(agc_late_i, trk_late_code);
  wire [GB_DESP_W-1:0] trk_late_dq = despread(agc_late_q, trk_late_code);

  // Chip stream to the search and despread stream to symbol sync
  reg trk_chip_valid_q;
  reg [GB_LVL_W-1:0] trk_chip_i_q;
  reg [GB_LVL_W-1:0] trk_chip_q_q;
  reg [GB_CHIP_W-1:0] trk_chip_index_q;
  reg [GB_DESP_W-1:0] trk_desp_i_q;
  reg [GB_DESP_W-1:0] trk_desp_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_chip_valid_q <= 1'b0;
      trk_chip_i_q <= {GB_LVL_W{1'b0}};
      trk_chip_q_q <= {GB_LVL_W{1'b0}};
      trk_chip_index_q <= {GB_CHIP_W{1'b0}};
      trk_desp_i_q <= {GB_DESP_W{1'b0}};
      trk_desp_q_q <= {GB_DESP_W{1'b0}};
    end else if (reg_srst) begin
      trk_chip_valid_q <= 1'b0;
      trk_chip_i_q <= {GB_LVL_W{1'b0}};
      trk_chip_q_q <= {GB_LVL_W{1'b0}};
      trk_chip_index_q <= {GB_CHIP_W{1'b0}};
      trk_desp_i_q <= {GB_DESP_W{1'b0}};
      trk_desp_q_q <= {GB_DESP_W{1'b0}};
    end else begin
      trk_chip_valid_q <= agc_prompt_valid;
      if (agc_prompt_valid) begin
        trk_chip_i_q <= agc_prompt_i;
        trk_chip_q_q <= agc_prompt_q;
        trk_chip_index_q <= trk_prompt_chip;
        trk_desp_i_q <= trk_prompt_di;
        trk_desp_q_q <= trk_prompt_dq;
      end
    end
  end

  assign trk_chip_valid = trk_chip_valid_q;
  assign trk_chip_i = trk_chip_i_q;
  assign trk_chip_q = trk_chip_q_q;
  assign trk_chip_index = trk_chip_index_q;
  assign trk_desp_valid = trk_chip_valid_q;
  assign trk_desp_i = trk_desp_i_q;
  assign trk_desp_q = trk_desp_q_q;

  // Dump requests
  reg trk_prompt_seen;
  reg [COUNT_W-1:0] trk_prompt_count;
  reg [GB_CHIP_W-1:0] trk_prompt_last;
  reg trk_count_req;
  reg trk_half_arm;
  reg trk_half_req;
  reg trk_half_done;
  wire [COUNT_W-1:0] trk_prompt_count_next = trk_prompt_count + {{(COUNT_W - 1) {1'b0}}, ~&trk_prompt_count};
  wire trk_request = (sym_boundary || trk_count_req) && trk_prompt_seen;
  wire [GB_CHIP_W-1:0] trk_request_after = chip_add(trk_prompt_last, 10'd1);

  // Half a symbol. Clamping SF/2 to 6 .. 15,345 gives the same as halving SF
  // clamped to 12 .. 30,690, as symbol sync clamps it.
  wire [COUNT_W-1:0] trk_sf_half = reg_sf[GB_SF_W-1:1];
  wire [COUNT_W-1:0] trk_half_len = (trk_sf_half < HALF_MIN) ? HALF_MIN :
      (trk_sf_half > HALF_MAX) ? HALF_MAX : trk_sf_half;
  wire trk_count_due = (reg_dump_len != 10'd0) &&
      (trk_prompt_count_next == {{(COUNT_W - GB_CHIP_W) {1'b0}}, reg_dump_len});

  // A half dump is asked for in the cycle where symbol sync would put the
  // boundary after the same chip, so that a symbol ending at the half makes a
  // whole dump instead of a half dump and a dump one cycle apart. Only one is
  // asked for between two dumps, because a larger SF after it would let the
  // count meet the half again.
  wire trk_half_request = trk_half_req && !trk_request;
  wire trk_close_request = trk_request || trk_half_request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_prompt_seen <= 1'b0;
      trk_prompt_count <= {COUNT_W{1'b0}};
      trk_prompt_last <= {GB_CHIP_W{1'b0}};
      trk_count_req <= 1'b0;
      trk_half_arm <= 1'b0;
      trk_half_req <= 1'b0;
      trk_half_done <= 1'b0;
    end else if (reg_srst) begin
      trk_prompt_seen <= 1'b0;
      trk_prompt_count <= {COUNT_W{1'b0}};
      trk_prompt_last <= {GB_CHIP_W{1'b0}};
      trk_count_req <= 1'b0;
      trk_half_arm <= 1'b0;
      trk_half_req <= 1'b0;
      trk_half_done <= 1'b0;
    end else begin
      trk_count_req <= 1'b0;
      trk_half_arm  <= 1'b0;
      trk_half_req  <= trk_half_arm && !trk_request;
      if (agc_prompt_valid) trk_prompt_last <= trk_prompt_chip;
      if (trk_request) trk_half_done <= 1'b0;
      else if (trk_half_request) trk_half_done <= 1'b1;
      if (trk_request) begin
        trk_prompt_seen <= agc_prompt_valid;
        trk_prompt_count <= agc_prompt_valid ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : {COUNT_W{1'b0}};
        trk_count_req <= agc_prompt_valid && (reg_dump_len == 10'd1);
      end else if (agc_prompt_valid) begin
        trk_prompt_seen <= 1'b1;
        trk_prompt_count <= trk_prompt_count_next;
        trk_count_req <= trk_count_due;
        trk_half_arm <= !sym_lock && !trk_half_done && !trk_count_due &&
            (trk_prompt_count_next == trk_half_len);
      end
    end
  end

  // Early correlator, with the latest chip held back
  reg [GB_CORR_W-1:0] trk_early_acc_i;
  reg [GB_CORR_W-1:0] trk_early_acc_q;
  reg [GB_DESP_W-1:0] trk_early_held_i;
  reg [GB_DESP_W-1:0] trk_early_held_q;
  reg [GB_CHIP_W-1:0] trk_early_held_chip;
  reg trk_early_held;
  wire trk_early_keep = trk_early_held && (trk_early_held_chip == trk_request_after);
  wire [GB_CORR_W-1:0] trk_early_with_i = trk_early_held ? corr_add(
      trk_early_acc_i, trk_early_held_i
  ) : trk_early_acc_i;
  wire [GB_CORR_W-1:0] trk_early_with_q = trk_early_held ? corr_add(
      trk_early_acc_q, trk_early_held_q
  ) : trk_early_acc_q;
  wire [GB_CORR_W-1:0] trk_early_close_i = trk_early_keep ? trk_early_acc_i : trk_early_with_i;
  wire [GB_CORR_W-1:0] trk_early_close_q = trk_early_keep ? trk_early_acc_q : trk_early_with_q;
  wire [GB_CORR_W-1:0] trk_early_rest_i = trk_early_keep ?
      {{(GB_CORR_W - GB_DESP_W) {trk_early_held_i[GB_DESP_W-1]}}, trk_early_held_i} :
      {GB_CORR_W{1'b0}};
  wire [GB_CORR_W-1:0] trk_early_rest_q = trk_early_keep ?
      {{(GB_CORR_W - GB_DESP_W) {trk_early_held_q[GB_DESP_W-1]}}, trk_early_held_q} :
      {GB_CORR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_early_acc_i <= {GB_CORR_W{1'b0}};
      trk_early_acc_q <= {GB_CORR_W{1'b0}};
      trk_early_held_i <= {GB_DESP_W{1'b0}};
      trk_early_held_q <= {GB_DESP_W{1'b0}};
      trk_early_held_chip <= {GB_CHIP_W{1'b0}};
      trk_early_held <= 1'b0;
    end else if (reg_srst) begin
      trk_early_acc_i <= {GB_CORR_W{1'b0}};
      trk_early_acc_q <= {GB_CORR_W{1'b0}};
      trk_early_held_i <= {GB_DESP_W{1'b0}};
      trk_early_held_q <= {GB_DESP_W{1'b0}};
      trk_early_held_chip <= {GB_CHIP_W{1'b0}};
      trk_early_held <= 1'b0;
    end else if (trk_close_request) begin
      if (agc_early_valid) begin
        trk_early_acc_i <= trk_early_rest_i;
        trk_early_acc_q <= trk_early_rest_q;
        trk_early_held_i <= trk_early_di;
        trk_early_held_q <= trk_early_dq;
        trk_early_held_chip <= trk_early_chip;
        trk_early_held <= 1'b1;
      end else begin
        trk_early_acc_i <= {GB_CORR_W{1'b0}};
        trk_early_acc_q <= {GB_CORR_W{1'b0}};
        trk_early_held  <= trk_early_keep;
      end
    end else if (agc_early_valid) begin
      trk_early_acc_i <= trk_early_with_i;
      trk_early_acc_q <= trk_early_with_q;
      trk_early_held_i <= trk_early_di;
      trk_early_held_q <= trk_early_dq;
      trk_early_held_chip <= trk_early_chip;
      trk_early_held <= 1'b1;
    end
  end

  // Prompt correlator. Beside the sum, a second sum takes the chips after a
  // half dump with their sign flipped, and a dump gives whichever of the two
  // is larger. Data that change sign at the half then keep the whole prompt
  // instead of cancelling.
  reg [GB_CORR_W-1:0] trk_prompt_acc_i;
  reg [GB_CORR_W-1:0] trk_prompt_acc_q;
  reg [GB_CORR_W-1:0] trk_flip_acc_i;
  reg [GB_CORR_W-1:0] trk_flip_acc_q;
  reg trk_flip_on;
  wire [GB_CORR_W-1:0] trk_prompt_first_i = {
    {(GB_CORR_W - GB_DESP_W) {trk_prompt_di[GB_DESP_W-1]}}, trk_prompt_di
  };
  wire [GB_CORR_W-1:0] trk_prompt_first_q = {
    {(GB_CORR_W - GB_DESP_W) {trk_prompt_dq[GB_DESP_W-1]}}, trk_prompt_dq
  };
  wire trk_flip_next = trk_flip_on || trk_half_request;
  wire [GB_DESP_W-1:0] trk_flip_di = trk_flip_next ? -trk_prompt_di : trk_prompt_di;
  wire [GB_DESP_W-1:0] trk_flip_dq = trk_flip_next ? -trk_prompt_dq : trk_prompt_dq;

  // prompt of a dump
  wire [GB_CORR_W:0] trk_prompt_size = magnitude(trk_prompt_acc_i) + magnitude(trk_prompt_acc_q);
  wire [GB_CORR_W:0] trk_flip_size = magnitude(trk_flip_acc_i) + magnitude(trk_flip_acc_q);
  wire trk_flip_pick = trk_flip_size > trk_prompt_size;
  wire [GB_CORR_W-1:0] trk_prompt_dump_i = trk_flip_pick ? trk_flip_acc_i : trk_prompt_acc_i;
  wire [GB_CORR_W-1:0] trk_prompt_dump_q = trk_flip_pick ? trk_flip_acc_q : trk_prompt_acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_prompt_acc_i <= {GB_CORR_W{1'b0}};
      trk_prompt_acc_q <= {GB_CORR_W{1'b0}};
      trk_flip_acc_i <= {GB_CORR_W{1'b0}};
      trk_flip_acc_q <= {GB_CORR_W{1'b0}};
      trk_flip_on <= 1'b0;
    end else if (reg_srst) begin
      trk_prompt_acc_i <= {GB_CORR_W{1'b0}};
      trk_prompt_acc_q <= {GB_CORR_W{1'b0}};
      trk_flip_acc_i <= {GB_CORR_W{1'b0}};
      trk_flip_acc_q <= {GB_CORR_W{1'b0}};
      trk_flip_on <= 1'b0;
    end else if (trk_request) begin
      trk_prompt_acc_i <= agc_prompt_valid ? trk_prompt_first_i : {GB_CORR_W{1'b0}};
      trk_prompt_acc_q <= agc_prompt_valid ? trk_prompt_first_q : {GB_CORR_W{1'b0}};
      trk_flip_acc_i <= agc_prompt_valid ? trk_prompt_first_i : {GB_CORR_W{1'b0}};
      trk_flip_acc_q <= agc_prompt_valid ? trk_prompt_first_q : {GB_CORR_W{1'b0}};
      trk_flip_on <= 1'b0;
    end else begin
      trk_flip_on <= trk_flip_next;
      if (agc_prompt_valid) begin
        trk_prompt_acc_i <= corr_add(trk_prompt_acc_i, trk_prompt_di);
        trk_prompt_acc_q <= corr_add(trk_prompt_acc_q, trk_prompt_dq);
        trk_flip_acc_i   <= corr_add(trk_flip_acc_i, trk_flip_di);
        trk_flip_acc_q   <= corr_add(trk_flip_acc_q, trk_flip_dq);
      end
    end
  end

  // Late correlator and the dump itself. A dump asked for while a half dump
  // still waits for its late chip closes with it as one whole dump, since no
  // early or late chip can be due to the dump alone before the next prompt
  // chip. Early chips that a slew brings in meanwhile join the half's sums.
  reg [GB_CORR_W-1:0] trk_late_acc_i;
  reg [GB_CORR_W-1:0] trk_late_acc_q;
  reg [GB_CHIP_W-1:0] trk_late_last;
  reg trk_late_seen;
  reg trk_late_wait;
  reg [GB_CHIP_W-1:0] trk_late_goal;
  reg [GB_CORR_W-1:0] trk_hold_early_i;
  reg [GB_CORR_W-1:0] trk_hold_early_q;
  reg [GB_CORR_W-1:0] trk_hold_prompt_i;
  reg [GB_CORR_W-1:0] trk_hold_prompt_q;
  reg trk_late_half;
  reg trk_dump_valid_q;
  reg trk_dump_half_q;
  reg [GB_CORR_W-1:0] trk_out_early_i;
  reg [GB_CORR_W-1:0] trk_out_early_q;
  reg [GB_CORR_W-1:0] trk_out_prompt_i;
  reg [GB_CORR_W-1:0] trk_out_prompt_q;
  reg [GB_CORR_W-1:0] trk_out_late_i;
  reg [GB_CORR_W-1:0] trk_out_late_q;
  wire trk_late_ready = trk_close_request && trk_late_seen && (trk_late_last == trk_prompt_last);
  wire trk_late_open = trk_late_wait || (trk_close_request && !trk_late_ready);
  wire [GB_CHIP_W-1:0] trk_late_target = trk_close_request ? trk_prompt_last : trk_late_goal;
  wire trk_merge = trk_request && trk_late_wait;
  wire [GB_CORR_W-1:0] trk_early_dump_i = trk_merge ? corr_join(
      trk_hold_early_i, trk_early_close_i
  ) : trk_early_close_i;
  wire [GB_CORR_W-1:0] trk_early_dump_q = trk_merge ? corr_join(
      trk_hold_early_q, trk_early_close_q
  ) : trk_early_close_q;
  wire trk_close_half = trk_half_request || (trk_late_wait && trk_late_half && !trk_request);
  wire trk_late_event = trk_late_open && (agc_late_valid || agc_prompt_valid);
  wire trk_late_take = trk_late_event && agc_late_valid && (trk_late_chip == trk_late_target);
  wire trk_late_close = trk_late_ready || trk_late_event;
  wire [GB_CORR_W-1:0] trk_late_first_i = {
    {(GB_CORR_W - GB_DESP_W) {trk_late_di[GB_DESP_W-1]}}, trk_late_di
  };
  wire [GB_CORR_W-1:0] trk_late_first_q = {
    {(GB_CORR_W - GB_DESP_W) {trk_late_dq[GB_DESP_W-1]}}, trk_late_dq
  };
  wire [GB_CORR_W-1:0] trk_late_add_i = corr_add(trk_late_acc_i, trk_late_di);
  wire [GB_CORR_W-1:0] trk_late_add_q = corr_add(trk_late_acc_q, trk_late_dq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_late_acc_i <= {GB_CORR_W{1'b0}};
      trk_late_acc_q <= {GB_CORR_W{1'b0}};
      trk_late_last <= {GB_CHIP_W{1'b0}};
      trk_late_seen <= 1'b0;
      trk_late_wait <= 1'b0;
      trk_late_goal <= {GB_CHIP_W{1'b0}};
      trk_hold_early_i <= {GB_CORR_W{1'b0}};
      trk_hold_early_q <= {GB_CORR_W{1'b0}};
      trk_hold_prompt_i <= {GB_CORR_W{1'b0}};
      trk_hold_prompt_q <= {GB_CORR_W{1'b0}};
      trk_late_half <= 1'b0;
      trk_dump_valid_q <= 1'b0;
      trk_dump_half_q <= 1'b0;
      trk_out_early_i <= {GB_CORR_W{1'b0}};
      trk_out_early_q <= {GB_CORR_W{1'b0}};
      trk_out_prompt_i <= {GB_CORR_W{1'b0}};
      trk_out_prompt_q <= {GB_CORR_W{1'b0}};
      trk_out_late_i <= {GB_CORR_W{1'b0}};
      trk_out_late_q <= {GB_CORR_W{1'b0}};
    end else if (reg_srst) begin
      trk_late_acc_i <= {GB_CORR_W{1'b0}};
      trk_late_acc_q <= {GB_CORR_W{1'b0}};
      trk_late_last <= {GB_CHIP_W{1'b0}};
      trk_late_seen <= 1'b0;
      trk_late_wait <= 1'b0;
      trk_late_goal <= {GB_CHIP_W{1'b0}};
      trk_hold_early_i <= {GB_CORR_W{1'b0}};
      trk_hold_early_q <= {GB_CORR_W{1'b0}};
      trk_hold_prompt_i <= {GB_CORR_W{1'b0}};
      trk_hold_prompt_q <= {GB_CORR_W{1'b0}};
      trk_late_half <= 1'b0;
      trk_dump_valid_q <= 1'b0;
      trk_dump_half_q <= 1'b0;
      trk_out_early_i <= {GB_CORR_W{1'b0}};
      trk_out_early_q <= {GB_CORR_W{1'b0}};
      trk_out_prompt_i <= {GB_CORR_W{1'b0}};
      trk_out_prompt_q <= {GB_CORR_W{1'b0}};
      trk_out_late_i <= {GB_CORR_W{1'b0}};
      trk_out_late_q <= {GB_CORR_W{1'b0}};
    end else begin
      trk_dump_valid_q <= trk_late_close;
      trk_dump_half_q  <= trk_late_close && trk_close_half;
      if (agc_late_valid) begin
        trk_late_last <= trk_late_chip;
        trk_late_seen <= 1'b1;
      end
      if (trk_close_request) begin
        trk_hold_early_i <= trk_early_dump_i;
        trk_hold_early_q <= trk_early_dump_q;
        trk_hold_prompt_i <= trk_prompt_dump_i;
        trk_hold_prompt_q <= trk_prompt_dump_q;
        trk_late_goal <= trk_prompt_last;
        trk_late_half <= trk_close_half;
      end
      if (trk_late_close) begin
        trk_late_wait <= 1'b0;
        trk_out_early_i <= trk_close_request ? trk_early_dump_i : trk_hold_early_i;
        trk_out_early_q <= trk_close_request ? trk_early_dump_q : trk_hold_early_q;
        trk_out_prompt_i <= trk_close_request ? trk_prompt_dump_i : trk_hold_prompt_i;
        trk_out_prompt_q <= trk_close_request ? trk_prompt_dump_q : trk_hold_prompt_q;
        trk_out_late_i <= trk_late_take ? trk_late_add_i : trk_late_acc_i;
        trk_out_late_q <= trk_late_take ? trk_late_add_q : trk_late_acc_q;
        trk_late_acc_i <= (agc_late_valid && !trk_late_take) ? trk_late_first_i : {GB_CORR_W{1'b0}};
        trk_late_acc_q <= (agc_late_valid && !trk_late_take) ? trk_late_first_q : {GB_CORR_W{1'b0}};
      end else begin
        if (trk_late_open) trk_late_wait <= 1'b1;
        if (agc_late_valid) begin
          trk_late_acc_i <= trk_late_add_i;
          trk_late_acc_q <= trk_late_add_q;
        end
      end
    end
  end

  assign trk_dump_valid = trk_dump_valid_q;
  assign trk_dump_half  = trk_dump_half_q;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_sf_odd = reg_sf[0];
  // verilator lint_on UNUSEDSIGNAL
  assign trk_early_i  = trk_out_early_i;
  assign trk_early_q  = trk_out_early_q;
  assign trk_prompt_i = trk_out_prompt_i;
  assign trk_prompt_q = trk_out_prompt_q;
  assign trk_late_i   = trk_out_late_i;
  assign trk_late_q   = trk_out_late_q;

endmodule
