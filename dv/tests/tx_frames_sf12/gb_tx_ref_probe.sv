// Return-link modulator probe against its reference model
package gb_tx_ref_pkg;
  import "DPI-C" function int gb_tx_ref_new();
  import "DPI-C" function void gb_tx_ref_restart(int model, int hard);
  import "DPI-C" function void gb_tx_ref_regs(int model, int ctrl, int sf, int frame_len, int taps, int init,
                                              int code_fcw);
  import "DPI-C" function void gb_tx_ref_cycle(int model, int wr_valid, int wr_data, int trk_chip, int trk_frac,
                                               int seq_track, int code_lock);
  import "DPI-C" function void gb_tx_ref_step(int model);
  import "DPI-C" function int gb_tx_ref_out(int model, int what);
  import "DPI-C" function int gb_tx_ref_error_hi(int model);

  import "DPI-C" function int gb_tx_rx_new();
  import "DPI-C" function void gb_tx_rx_reset(int rx, int clear_expected);
  import "DPI-C" function void gb_tx_rx_gap(int rx);
  import "DPI-C" function void gb_tx_rx_idle_len(int rx, int len);
  import "DPI-C" function void gb_tx_rx_push_byte(int rx, int value);
  import "DPI-C" function int gb_tx_rx_push_end(int rx);
  import "DPI-C" function void gb_tx_rx_symbol(int rx, int value);
  import "DPI-C" function int gb_tx_rx_count(int rx, int what);

  // model outputs
  localparam int OUT_READY = 0;
  localparam int OUT_BOUNDARY = 1;
  localparam int OUT_STATUS = 2;
  localparam int OUT_EVT_FRAME = 3;
  localparam int OUT_EVT_IDLE = 4;
  localparam int OUT_EVT_SLOT_FREE = 5;
  localparam int OUT_DAC_NEG = 6;
  localparam int OUT_CHIP = 7;
  localparam int OUT_FRAC = 8;
  localparam int OUT_EPOCH = 9;
  localparam int OUT_SLAVED = 10;
  localparam int OUT_CHIP_FIRST = 11;
  localparam int OUT_CODE_BIT = 12;
  localparam int OUT_SYMBOL_FIRST = 13;
  localparam int OUT_FRAME_FIRST = 14;
  localparam int OUT_SENDING_DAC = 15;
  localparam int OUT_STEP = 16;
  localparam int OUT_MODE_SLAVED = 17;
  localparam int OUT_STEERING = 18;
  localparam int OUT_DAC_CHIP = 21;

  // receiver counts
  localparam int RX_DATA_OK = 0;
  localparam int RX_IDLE_OK = 1;
  localparam int RX_FRAME_ERRORS = 2;
  localparam int RX_ASM_MISSING = 3;
  localparam int RX_UNEXPECTED = 4;
  localparam int RX_SYMBOL_ERRORS = 5;
  localparam int RX_WAITING = 6;
  localparam int RX_BITS = 8;
  localparam int RX_STATE = 9;
  localparam int RX_BYTES = 10;
  localparam int RX_IN_FRAME = 1;

  localparam longint GB_TX_B = 65536;
  localparam int PROBES = 2;
  int tx_probes = 0;
  int tx_model[PROBES];
  int tx_rx[PROBES];
  longint tx_checked[PROBES];
  longint tx_errors[PROBES];
  longint tx_chips[PROBES];
  longint tx_chip_errors[PROBES];
  longint tx_symbols[PROBES];
  longint tx_slaved_cycles[PROBES];
  longint tx_steering_cycles[PROBES];
  // largest distance of the step from the receive rate in slaved mode, 2^-32 chip
  longint tx_max_offset[PROBES];
  // a phase step that is not the model's step, or above one chip
  longint tx_phase_jumps[PROBES];

  // times of the clock edges that end the cycles whose DAC sample is the
  // first of transmit chip 0, and the chip level that the DAC sample of the
  // current cycle carries
  realtime tx_dac_epoch_time[$];
  logic tx_dac_chip_on[PROBES];
  logic tx_dac_chip_neg[PROBES];
endpackage

module gb_tx_ref_probe (
    input logic clk,
    input logic rst_n,
    input logic [4:0] reg_tx_ctrl,
    input logic [14:0] reg_tx_sf,
    input logic [10:0] reg_tx_frame_len,
    input logic [31:0] reg_tx_code_taps,
    input logic [31:0] reg_tx_code_init,
    input logic [31:0] reg_code_fcw,
    input logic reg_tx_wr_valid,
    input logic [31:0] reg_tx_wr_data,
    input logic tx_wr_ready,
    input logic [9:0] trk_code_chip,
    input logic [31:0] trk_code_frac,
    input logic seq_track,
    input logic loop_code_lock,
    input logic tx_frame_boundary,
    input logic [31:0] tx_status,
    input logic tx_evt_frame,
    input logic tx_evt_idle,
    input logic tx_evt_slot_free,
    input logic tx_chip_on,
    input logic tx_chip_neg,
    input logic [9:0] tx_code_chip,
    input logic [31:0] tx_code_frac,
    input logic [31:0] tx_code_epoch,
    input logic tx_slaved,
    input logic tx_illegal
);
  import gb_tx_ref_pkg::*;

  int id;
  int model;
  int rx;
  bit in_symbol = 1'b0;
  int symbol_bit;
  bit symbol_bad;
  bit was_soft = 1'b0;
  logic [31:0] prev_frac;
  logic [9:0] prev_chip;
  bit have_prev = 1'b0;
  int prev_step;
  bit prev_mode_slaved = 1'b0;
  logic [31:0] rx_frac_h1 = '0;
  logic [31:0] rx_frac_h2 = '0;
  logic [31:0] rx_frac_h3 = '0;
  logic chip_on_q = 1'b0;
  logic chip_neg_q = 1'b0;

  initial begin
    id = tx_probes;
    tx_probes++;
    model = gb_tx_ref_new();
    rx = gb_tx_rx_new();
    tx_model[id] = model;
    tx_rx[id] = rx;
    tx_checked[id] = 0;
    tx_errors[id] = 0;
    tx_chips[id] = 0;
    tx_chip_errors[id] = 0;
    tx_symbols[id] = 0;
    tx_slaved_cycles[id] = 0;
    tx_steering_cycles[id] = 0;
    tx_max_offset[id] = 0;
    tx_phase_jumps[id] = 0;
  end

  function automatic void mismatch(string what);
    tx_errors[id]++;
    if (tx_errors[id] <= 10) $error("tx probe %0d: %s", id, what);
  endfunction

  function automatic void compare(string name, longint observed, longint expected);
    if (observed != expected) mismatch($sformatf("%s 0x%0h, model 0x%0h", name, observed, expected));
  endfunction

  function automatic void end_symbol();
    if (in_symbol) begin
      gb_tx_rx_symbol(rx, symbol_bit);
      tx_symbols[id]++;
      if (symbol_bad) tx_chip_errors[id]++;
    end
    in_symbol = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gb_tx_ref_restart(model, 1);
      gb_tx_rx_reset(rx, 1);
      in_symbol = 1'b0;
      have_prev = 1'b0;
      chip_on_q = 1'b0;
      chip_neg_q = 1'b0;
    end else begin
      gb_tx_ref_regs(model, int'(reg_tx_ctrl), int'(reg_tx_sf), int'(reg_tx_frame_len), int'(reg_tx_code_taps),
                     int'(reg_tx_code_init), int'(reg_code_fcw));
      gb_tx_ref_cycle(model, int'(reg_tx_wr_valid), int'(reg_tx_wr_data), int'(trk_code_chip), int'(trk_code_frac),
                      int'(seq_track), int'(loop_code_lock));

      // outputs of the cycle that ends here
      tx_checked[id]++;
      compare("tx_wr_ready", longint'(tx_wr_ready), longint'(gb_tx_ref_out(model, OUT_READY)));
      compare("tx_frame_boundary", longint'(tx_frame_boundary), longint'(gb_tx_ref_out(model, OUT_BOUNDARY)));
      compare("tx_status", longint'(tx_status), longint'(unsigned'(gb_tx_ref_out(model, OUT_STATUS))));
      compare("tx_evt_frame", longint'(tx_evt_frame), longint'(gb_tx_ref_out(model, OUT_EVT_FRAME)));
      compare("tx_evt_idle", longint'(tx_evt_idle), longint'(gb_tx_ref_out(model, OUT_EVT_IDLE)));
      compare("tx_evt_slot_free", longint'(tx_evt_slot_free), longint'(gb_tx_ref_out(model, OUT_EVT_SLOT_FREE)));
      compare("tx_chip_on", longint'(chip_on_q), longint'(gb_tx_ref_out(model, OUT_SENDING_DAC)));
      if (chip_on_q) compare("tx_chip_neg", longint'(chip_neg_q), longint'(gb_tx_ref_out(model, OUT_DAC_NEG)));
      compare("tx_code_chip", longint'(tx_code_chip), longint'(gb_tx_ref_out(model, OUT_CHIP)));
      compare("tx_code_frac", longint'(tx_code_frac), longint'(unsigned'(gb_tx_ref_out(model, OUT_FRAC))));
      compare("tx_code_epoch", longint'(tx_code_epoch), longint'(unsigned'(gb_tx_ref_out(model, OUT_EPOCH))));
      compare("tx_slaved", longint'(tx_slaved), longint'(gb_tx_ref_out(model, OUT_SLAVED)));
      compare("tx_illegal", longint'(tx_illegal), 0);

      // The phase moves by the model's step only, less than one chip a
      // cycle, and in slaved mode that step is within B of the receive rate.
      if (have_prev) begin
        longint moved;
        longint offset;
        moved = (longint'(tx_code_chip) - longint'(prev_chip)) * 64'sd4294967296 +
                (longint'(tx_code_frac) - longint'(prev_frac));
        if (moved < 0) moved += 64'sd1023 * 64'sd4294967296;
        if (moved != longint'(unsigned'(32'(prev_step))) || moved >= 64'sd4294967296) begin
          tx_phase_jumps[id]++;
          if (tx_phase_jumps[id] <= 5)
            $error("tx probe %0d: code phase moved by 0x%0h, step 0x%08h expected", id, moved, 32'(prev_step));
        end
        if (prev_mode_slaved) begin
          logic [31:0] rate;
          rate = rx_frac_h2 - rx_frac_h3;
          offset = moved - longint'(rate);
          if (offset < 0) offset = -offset;
          if (offset > tx_max_offset[id]) tx_max_offset[id] = offset;
        end
      end

      // the first sample of transmit chip 0 leaves in this cycle
      if (gb_tx_ref_out(model, OUT_CHIP_FIRST) != 0 && gb_tx_ref_out(model, OUT_DAC_CHIP) == 0)
        tx_dac_epoch_time.push_back($realtime);

      // receiver: the sign of the first sample of each chip, despread
      if (gb_tx_ref_out(model, OUT_SENDING_DAC) != 0) begin
        if (gb_tx_ref_out(model, OUT_CHIP_FIRST) != 0) begin
          int bit_value;
          bit_value = int'(chip_neg_q) ^ gb_tx_ref_out(model, OUT_CODE_BIT);
          tx_chips[id]++;
          if (gb_tx_ref_out(model, OUT_SYMBOL_FIRST) != 0) begin
            end_symbol();
            in_symbol = 1'b1;
            symbol_bit = bit_value;
            symbol_bad = 1'b0;
          end else if (in_symbol && bit_value != symbol_bit) begin
            symbol_bad = 1'b1;
          end
        end
      end else if (in_symbol) begin
        end_symbol();
        gb_tx_rx_gap(rx);
      end

      // soft reset: the FIFO and the encoder start again
      if (reg_tx_ctrl[1]) begin
        if (!was_soft) begin
          gb_tx_rx_reset(rx, 1);
          in_symbol = 1'b0;
        end
      end
      was_soft = reg_tx_ctrl[1];

      // slave mode figures of this cycle
      if (gb_tx_ref_out(model, OUT_SLAVED) != 0) tx_slaved_cycles[id]++;
      if (gb_tx_ref_out(model, OUT_STEERING) != 0) tx_steering_cycles[id]++;

      prev_chip = tx_code_chip;
      prev_frac = tx_code_frac;
      have_prev = !reg_tx_ctrl[1];
      chip_on_q = tx_chip_on;
      chip_neg_q = tx_chip_neg;
      gb_tx_ref_step(model);
      prev_step = gb_tx_ref_out(model, OUT_STEP);
      prev_mode_slaved = gb_tx_ref_out(model, OUT_MODE_SLAVED) != 0;
    end
  end

  always @(negedge clk) begin
    tx_dac_chip_on[id] = chip_on_q;
    tx_dac_chip_neg[id] = chip_neg_q;
  end

  // receive fractions of the cycles before, for the rate offset
  always @(posedge clk) begin
    rx_frac_h3 <= rx_frac_h2;
    rx_frac_h2 <= rx_frac_h1;
    rx_frac_h1 <= trk_code_frac;
  end
endmodule
