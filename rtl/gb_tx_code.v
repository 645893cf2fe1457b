// Code NCO and Gold generator of the return link. The NCO freewheels at the
// held rate, or in slaved mode steps at the receive rate plus a bounded
// correction that walks the phase onto the receive phase of two cycles ago
// and then keeps it there. The generator holds its initial states for the
// whole of chip 0, so every epoch repairs it.
module gb_tx_code (
    input wire clk,
    input wire rst_n,
    input wire tx_clear,
    input wire reg_slave_en,
    input wire reg_slave_ch,
    input wire [31:0] reg_code_fcw,
    input wire [9:0] reg_g1_taps,
    input wire [9:0] reg_g2_taps,
    input wire [9:0] reg_g1_init,
    input wire [9:0] reg_g2_init,
    input wire [9:0] trk_code_chip,
    input wire [31:0] trk_code_frac,
    input wire seq_track,
    input wire loop_code_lock,
    output wire tx_chip_next,
    output wire tx_epoch_next,
    output wire tx_code_bit,
    output wire [9:0] tx_code_chip,
    output wire [31:0] tx_code_frac,
    output wire [31:0] tx_code_epoch,
    output wire tx_slaved,
    output wire tx_steering
);

  // The shared header is included whole, so most of its names are unused.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FRAC_W = GB_CODE_FRAC_W;
  localparam ERR_W = GB_CHIP_W + FRAC_W;
  localparam CORR_W = 18;
  localparam DIFF_W = GB_CHIP_W + 2;
  localparam [GB_CHIP_W-1:0] LAST_CHIP = 10'd1022;
  localparam [DIFF_W-1:0] CODE_LEN = 12'd1023;
  localparam [DIFF_W-1:0] WRAP_UP = 12'd511;
  localparam [DIFF_W-1:0] WRAP_DOWN = 12'hE00;
  localparam [CORR_W-1:0] STEER_MAX = 18'h10000;
  localparam [CORR_W-1:0] STEER_MIN = 18'h30000;
  localparam [FRAC_W-1:0] RATE_LOW = 32'h0001_0000;
  localparam [FRAC_W-1:0] RATE_HIGH = 32'hFFFE_FFFF;
  localparam [GB_LFSR_W-1:0] LFSR_RST = 10'h3FF;

  function [GB_LFSR_W-1:0] lfsr_step;
    input [GB_LFSR_W-1:0] state;
    input [GB_LFSR_W-1:0] taps;
    begin
      lfsr_step = {state[GB_LFSR_W-2:0], ^(state & taps)};
    end
  endfunction

  // Slave request and receive phase, two stages
  reg tx_slave_ch_q;
  reg tx_req_s1;
  reg tx_req_s2;
  reg [GB_CHIP_W-1:0] tx_rx_chip_s1;
  reg [GB_CHIP_W-1:0] tx_rx_chip_s2;
  reg [FRAC_W-1:0] tx_rx_frac_s1;
  reg [FRAC_W-1:0] tx_rx_frac_s2;
  reg [FRAC_W-1:0] tx_rx_rate_s2;
  wire tx_req = reg_slave_en && seq_track && loop_code_lock && (reg_slave_ch == tx_slave_ch_q);
  wire tx_mode = tx_req_s1 && tx_req_s2;
  wire tx_mode_next = tx_req && tx_req_s1;

  // No correction at rates within B of 0 or of one chip per sample, so the
  // slaved step never wraps and needs no clamp.
  wire [FRAC_W-1:0] tx_rx_rate = trk_code_frac - tx_rx_frac_s1;
  wire tx_rate_steerable = (tx_rx_rate >= RATE_LOW) && (tx_rx_rate <= RATE_HIGH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_slave_ch_q <= 1'b0;
      tx_req_s1 <= 1'b0;
      tx_req_s2 <= 1'b0;
      tx_rx_chip_s1 <= {GB_CHIP_W{1'b0}};
      tx_rx_chip_s2 <= {GB_CHIP_W{1'b0}};
      tx_rx_frac_s1 <= {FRAC_W{1'b0}};
      tx_rx_frac_s2 <= {FRAC_W{1'b0}};
      tx_rx_rate_s2 <= {FRAC_W{1'b0}};
    end else if (tx_clear) begin
      tx_slave_ch_q <= reg_slave_ch;
      tx_req_s1 <= 1'b0;
      tx_req_s2 <= 1'b0;
      tx_rx_chip_s1 <= {GB_CHIP_W{1'b0}};
      tx_rx_chip_s2 <= {GB_CHIP_W{1'b0}};
      tx_rx_frac_s1 <= {FRAC_W{1'b0}};
      tx_rx_frac_s2 <= {FRAC_W{1'b0}};
      tx_rx_rate_s2 <= {FRAC_W{1'b0}};
    end else begin
      tx_slave_ch_q <= reg_slave_ch;
      tx_req_s1 <= tx_req;
      tx_req_s2 <= tx_req_s1;
      tx_rx_chip_s1 <= trk_code_chip;
      tx_rx_chip_s2 <= tx_rx_chip_s1;
      tx_rx_frac_s1 <= trk_code_frac;
      tx_rx_frac_s2 <= tx_rx_frac_s1;
      tx_rx_rate_s2 <= tx_rx_rate;
    end
  end

  // Held rate and its flag, voted
  wire [FRAC_W-1:0] tx_hold_rate;
  wire tx_hold_valid;
  wire [FRAC_W-1:0] tx_hold_rate_next = tx_clear ? {FRAC_W{1'b0}} :
      tx_mode ? tx_rx_rate_s2 : tx_hold_rate;
  wire tx_hold_valid_next = !tx_clear && (tx_mode || tx_hold_valid);

  gb_vote_reg #(
      .W(FRAC_W)
  ) u_tx_hold_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .next (tx_hold_rate_next),
      .q    (tx_hold_rate)
  );

  gb_vote_reg #(
      .W(1)
  ) u_tx_hold_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .next (tx_hold_valid_next),
      .q    (tx_hold_valid)
  );

  // Step of this cycle
  reg [GB_CHIP_W-1:0] tx_chip;
  reg [FRAC_W-1:0] tx_frac;
  wire [GB_EPOCH_W-1:0] tx_epoch;
  reg [CORR_W-1:0] tx_corr;
  wire [FRAC_W-1:0] tx_steer_step = tx_rx_rate_s2 +
      {{(FRAC_W - CORR_W) {tx_corr[CORR_W-1]}}, tx_corr};
  reg [FRAC_W-1:0] tx_step;

  always @(*) begin
    if (tx_mode) tx_step = tx_steer_step;
    else if (tx_hold_valid) tx_step = tx_hold_rate;
    else tx_step = reg_code_fcw;
  end

  // Code NCO
  wire [FRAC_W:0] tx_frac_sum = {1'b0, tx_frac} + {1'b0, tx_step};
  wire tx_carry = tx_frac_sum[FRAC_W];
  wire tx_last = (tx_chip >= LAST_CHIP);
  wire tx_wrap = tx_carry && tx_last;
  wire tx_chip0_next = tx_carry ? tx_last : (tx_chip == {GB_CHIP_W{1'b0}});

  // Epoch count, voted
  wire [GB_EPOCH_W-1:0] tx_epoch_count = tx_clear ? {GB_EPOCH_W{1'b0}} :
      tx_wrap ? tx_epoch + 32'd1 : tx_epoch;

  gb_vote_reg #(
      .W(GB_EPOCH_W)
  ) u_tx_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .next (tx_epoch_count),
      .q    (tx_epoch)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_chip <= {GB_CHIP_W{1'b0}};
      tx_frac <= {FRAC_W{1'b0}};
    end else if (tx_clear) begin
      tx_chip <= {GB_CHIP_W{1'b0}};
      tx_frac <= {FRAC_W{1'b0}};
    end else begin
      tx_frac <= tx_frac_sum[FRAC_W-1:0];
      if (tx_wrap) tx_chip <= {GB_CHIP_W{1'b0}};
      else if (tx_carry) tx_chip <= tx_chip + 10'd1;
    end
  end

  // Phase error to the target, the short way round the code
  wire [FRAC_W:0] tx_err_frac = {1'b0, tx_rx_frac_s2} - {1'b0, tx_frac};
  wire [DIFF_W-1:0] tx_err_raw = {2'b00, tx_rx_chip_s2} - {2'b00, tx_chip} -
      {{(DIFF_W - 1) {1'b0}}, tx_err_frac[FRAC_W]};
  // After the wrap the chip error is -512 .. 510, so the whole error with its
  // fraction lies in -512 .. +511 chips, as the code is 1,023 chips long.
  // verilator lint_off UNUSEDSIGNAL
  reg [DIFF_W-1:0] tx_err_chip;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    if (!tx_err_raw[DIFF_W-1] && (tx_err_raw >= WRAP_UP)) tx_err_chip = tx_err_raw - CODE_LEN;
    else if (tx_err_raw[DIFF_W-1] && (tx_err_raw < WRAP_DOWN)) tx_err_chip = tx_err_raw + CODE_LEN;
    else tx_err_chip = tx_err_raw;
  end

  wire [ERR_W-1:0] tx_err = {tx_err_chip[GB_CHIP_W-1:0], tx_err_frac[FRAC_W-1:0]};
  wire tx_err_zero = (tx_err == {ERR_W{1'b0}});
  wire [ERR_W:0] tx_err_left = {tx_err[ERR_W-1], tx_err} -
      {{(ERR_W + 1 - CORR_W) {tx_corr[CORR_W-1]}}, tx_corr};
  wire tx_left_high = !tx_err_left[ERR_W] &&
      (tx_err_left > {{(ERR_W + 1 - CORR_W) {1'b0}}, STEER_MAX});
  wire tx_left_low = tx_err_left[ERR_W] &&
      (tx_err_left < {{(ERR_W + 1 - CORR_W) {1'b1}}, STEER_MIN});
  reg [CORR_W-1:0] tx_corr_next;

  always @(*) begin
    if (!tx_mode_next || !tx_rate_steerable) tx_corr_next = {CORR_W{1'b0}};
    else if (tx_left_high) tx_corr_next = STEER_MAX;
    else if (tx_left_low) tx_corr_next = STEER_MIN;
    else tx_corr_next = tx_err_left[CORR_W-1:0];
  end

  reg tx_slaved_q;
  reg tx_steering_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_corr <= {CORR_W{1'b0}};
      tx_slaved_q <= 1'b0;
      tx_steering_q <= 1'b0;
    end else if (tx_clear) begin
      tx_corr <= {CORR_W{1'b0}};
      tx_slaved_q <= 1'b0;
      tx_steering_q <= 1'b0;
    end else begin
      tx_corr <= tx_corr_next;
      tx_slaved_q <= tx_mode && tx_err_zero;
      tx_steering_q <= tx_mode && !tx_err_zero;
    end
  end

  // Gold generator, loaded in every cycle of chip 0
  reg [GB_LFSR_W-1:0] tx_gen1;
  reg [GB_LFSR_W-1:0] tx_gen2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_gen1 <= LFSR_RST;
      tx_gen2 <= LFSR_RST;
    end else if (tx_clear || tx_chip0_next) begin
      tx_gen1 <= reg_g1_init;
      tx_gen2 <= reg_g2_init;
    end else if (tx_carry) begin
      tx_gen1 <= lfsr_step(tx_gen1, reg_g1_taps);
      tx_gen2 <= lfsr_step(tx_gen2, reg_g2_taps);
    end
  end

  assign tx_chip_next  = tx_carry;
  assign tx_epoch_next = tx_wrap;
  assign tx_code_bit   = tx_gen1[GB_LFSR_W-1] ^ tx_gen2[GB_LFSR_W-1];
  assign tx_code_chip  = tx_chip;
  assign tx_code_frac  = tx_frac;
  assign tx_code_epoch = tx_epoch;
  assign tx_slaved     = tx_slaved_q;
  assign tx_steering   = tx_steering_q;

endmodule
