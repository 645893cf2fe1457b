// Return-link checks of the top-level tests, included after gb_meas_top.svh

localparam real CLOCK_NS = 12.207;
localparam real RF_HZ = 2.2e9;
localparam real CHIP_HZ = 3.069e6;

// DAC pins against the modulator's chip level of the cycle before. The
// carrier words stay at reset here, so the carrier phase is 0 and a chip
// gives (+A, 0) or (-A, 0) at the reset TX_AMP.
localparam logic [11:0] TX_AMP_PIN = 12'(REG_TX_AMP_RST);
longint unsigned dac_pin_errors = 0;
always @(posedge clk) begin
  if (rst_n && tx_probes > 0) begin
    logic [11:0] expected_i;
    expected_i = !tx_dac_chip_on[0] ? 12'd0 : tx_dac_chip_neg[0] ? -TX_AMP_PIN : TX_AMP_PIN;
    if (dac_i !== expected_i || dac_q !== 12'd0) begin
      dac_pin_errors++;
      if (dac_pin_errors <= 5)
        $error("DAC pins %0d/%0d, %0d/0 expected from the modulator's chip level", $signed(dac_i), $signed(dac_q),
               $signed(expected_i));
    end
  end
end

// code epochs of channel 0's stimulus at the ADC pins: the time of the clock
// edge that ends the cycle of the first sample of each code period
realtime adc_epoch_time[$];
real adc_last_phase = -1.0;
always @(negedge clk) begin
  if (source_on[0]) begin
    real p;
    p = gb_model_pkg::gb_stim_true_code_phase(source[0]);
    if (adc_last_phase >= 0.0 && p < adc_last_phase - 511.5) adc_epoch_time.push_back($realtime + CLOCK_NS / 2.0);
    adc_last_phase = p;
  end
end

// Pair every DAC epoch after from_time with the ADC epoch that precedes it
// by about the stated delay, and check the delay in samples.
int turn_checked = 0;
int turn_bad = 0;
task automatic check_turnaround(realtime from_time, realtime to_time, int slack, string what);
  int checked = 0;
  int bad = 0;
  int lo = 99999;
  int hi = -99999;
  foreach (tx_dac_epoch_time[i]) begin
    realtime td = tx_dac_epoch_time[i];
    if (td < from_time || td > to_time) continue;
    foreach (adc_epoch_time[j]) begin
      realtime ta = adc_epoch_time[j];
      int delay;
      if (ta > td || td - ta > 1000.0 * CLOCK_NS) continue;
      delay = $rtoi((td - ta) / CLOCK_NS + 0.5);
      checked++;
      if (delay < lo) lo = delay;
      if (delay > hi) hi = delay;
      if (delay < TURNAROUND_SAMPLES - slack || delay > TURNAROUND_SAMPLES + slack) begin
        bad++;
        if (bad <= 5)
          fail($sformatf("%s: DAC code epoch at %0.1f ns is %0d samples after the ADC code epoch, %0d expected", what,
                         td, delay, TURNAROUND_SAMPLES));
      end
    end
  end
  $display("%s: %0d code epochs, DAC after ADC by %0d to %0d samples", what, checked, lo, hi);
  if (checked == 0) fail($sformatf("%s: no DAC code epoch near an ADC code epoch", what));
  turn_checked += checked;
  turn_bad += bad;
endtask

// A frame written over APB word by word. A word refused for want of room is
// offered again until it is taken, and the refusals are counted.
int tx_refused = 0;
task automatic tx_write_frame(int len, int vcid);
  logic [7:0] bytes[];
  logic [15:0] crc;
  int unsigned state = 32'h1234_0000 + 32'(vcid * 77 + len);
  bytes = new[len];
  bytes[0] = 8'h45;
  bytes[1] = 8'(vcid & 6'h3F);
  for (int i = 2; i < len - 2; i++) begin
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    bytes[i] = 8'(state >> 11);
  end
  crc = 16'hFFFF;
  for (int i = 0; i < len - 2; i++) begin
    crc ^= {bytes[i], 8'h00};
    for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
  end
  bytes[len-2] = crc[15:8];
  bytes[len-1] = crc[7:0];
  for (int w = 0; w < (len + 3) / 4; w++) begin
    logic [31:0] word;
    logic [31:0] unused;
    bit slverr;
    word = '0;
    for (int b = 0; b < 4; b++) if (4 * w + b < len) word[8*b+:8] = bytes[4*w+b];
    do begin
      apb.transfer(1'b1, REG_TX_FIFO_DATA, word, 4'hF, unused, slverr);
      if (slverr) begin
        tx_refused++;
        repeat (500) @(posedge clk);
      end
    end while (slverr);
  end
  foreach (bytes[i]) gb_tx_rx_push_byte(tx_rx[0], int'(bytes[i]));
  void'(gb_tx_rx_push_end(tx_rx[0]));
endtask

task automatic tx_commit(int sf, int frame_len, logic [31:0] ctrl);
  apb.write(REG_TX_SF, 32'(sf));
  apb.write(REG_TX_FRAME, 32'(frame_len));
  apb.write(REG_TX_CTRL, ctrl | (32'h1 << TX_CTRL_COMMIT));
endtask

// the modulator's probe, the receiver and the pins at the end of a run
function automatic void tx_report(int min_data, int min_idle);
  int rx;
  if (tx_probes == 0) begin
    fail("no return-link modulator in the design");
    return;
  end
  rx = tx_rx[0];
  $display("tx probe: %0d cycles, %0d chips, %0d symbols, %0d model mismatches, %0d phase steps off the model",
           tx_checked[0], tx_chips[0], tx_symbols[0], tx_errors[0], tx_phase_jumps[0]);
  $display("receiver: %0d data frames, %0d idle frames, %0d bad frames, %0d missing markers, %0d unexpected",
           gb_tx_rx_count(rx, RX_DATA_OK), gb_tx_rx_count(rx, RX_IDLE_OK), gb_tx_rx_count(rx, RX_FRAME_ERRORS),
           gb_tx_rx_count(rx, RX_ASM_MISSING), gb_tx_rx_count(rx, RX_UNEXPECTED));
  $display("slave: %0d slaved cycles, %0d steering, largest step offset from the receive rate %0d (bound %0d)",
           tx_slaved_cycles[0], tx_steering_cycles[0], tx_max_offset[0], GB_TX_B);
  if (tx_errors[0] != 0) fail($sformatf("%0d return-link mismatches with the model", tx_errors[0]));
  if (tx_phase_jumps[0] != 0) fail($sformatf("%0d return-link phase steps that are not the model's step",
                                             tx_phase_jumps[0]));
  if (tx_max_offset[0] > GB_TX_B) fail("return-link step more than B from the receive rate in slaved mode");
  if (tx_chip_errors[0] != 0) fail("chips of one return-link symbol disagree after despreading");
  if (gb_tx_rx_count(rx, RX_SYMBOL_ERRORS) != 0) fail("return-link symbol pairs that the encoder cannot give");
  if (gb_tx_rx_count(rx, RX_FRAME_ERRORS) != 0) fail("return-link frames that differ from what was written");
  if (gb_tx_rx_count(rx, RX_ASM_MISSING) != 0) fail("a return-link frame not followed by the next marker");
  if (gb_tx_rx_count(rx, RX_UNEXPECTED) != 0) fail("a return-link data frame that software did not write");
  if (gb_tx_rx_count(rx, RX_DATA_OK) < min_data) fail($sformatf("%0d return-link data frames received, %0d wanted",
                                                               gb_tx_rx_count(rx, RX_DATA_OK), min_data));
  if (gb_tx_rx_count(rx, RX_IDLE_OK) < min_idle) fail($sformatf("%0d idle frames received, %0d wanted",
                                                               gb_tx_rx_count(rx, RX_IDLE_OK), min_idle));
  if (dac_pin_errors != 0)
    fail($sformatf("%0d cycles with the DAC pins off the modulator's chip level", dac_pin_errors));
endfunction

// the Doppler word that software predicts for an RF Doppler, for CH_DOP_CENTRE
function automatic logic [31:0] doppler_word(real doppler_hz);
  return 32'($rtoi(-doppler_hz * 4294967296.0 / FS_HZ));
endfunction

function automatic logic [15:0] aid_ratio();
  return 16'($rtoi(CHIP_HZ / RF_HZ * 16777216.0 + 0.5));
endfunction
