// Shared body of the return-link unit tests

// A test may set GB_TX_WATCHDOG (cycles) before the include.
`ifndef GB_TX_WATCHDOG
`define GB_TX_WATCHDOG 2000000
`endif

import gb_tx_ref_pkg::*;

localparam logic [31:0] NOMINAL_FCW = 32'h0997_3333;
localparam logic [31:0] TAPS_RST = 32'h03A6_0204;
localparam logic [31:0] INIT_RST = 32'h0155_03FF;
localparam int CTRL_ENABLE = 0;
localparam int CTRL_SRST = 1;
localparam int CTRL_SLAVE_EN = 3;
localparam int CTRL_SLAVE_CH = 4;

logic clk = 1'b0;
logic rst_n = 1'b0;
logic [4:0] reg_tx_ctrl = '0;
logic [14:0] reg_tx_sf = 15'd12;
logic [10:0] reg_tx_frame_len = 11'd8;
logic [31:0] reg_tx_code_taps = TAPS_RST;
logic [31:0] reg_tx_code_init = INIT_RST;
logic [31:0] reg_code_fcw = NOMINAL_FCW;
logic reg_tx_wr_valid = 1'b0;
logic [31:0] reg_tx_wr_data = '0;
logic [9:0] trk_code_chip = '0;
logic [31:0] trk_code_frac = '0;
logic [31:0] trk_code_epoch = '0;
logic [31:0] loop_code_offset = '0;
logic seq_track = 1'b0;
logic loop_code_lock = 1'b0;
wire tx_wr_ready;
wire tx_frame_boundary;
wire [31:0] tx_status;
wire tx_evt_frame;
wire tx_evt_idle;
wire tx_evt_slot_free;
wire tx_chip_on;
wire tx_chip_neg;
wire [9:0] tx_code_chip;
wire [31:0] tx_code_frac;
wire [31:0] tx_code_epoch;
wire tx_slaved;
wire tx_illegal;

longint unsigned cycle = 0;
int unsigned test_errors = 0;
int unsigned rng = 32'h2545_F491;

always #5 clk = ~clk;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cycle <= 0;
  else cycle <= cycle + 1;
end

gb_tx_mod dut (
    .clk(clk),
    .rst_n(rst_n),
    .reg_tx_ctrl(reg_tx_ctrl),
    .reg_tx_sf(reg_tx_sf),
    .reg_tx_frame_len(reg_tx_frame_len),
    .reg_tx_code_taps(reg_tx_code_taps),
    .reg_tx_code_init(reg_tx_code_init),
    .reg_code_fcw(reg_code_fcw),
    .reg_tx_wr_valid(reg_tx_wr_valid),
    .reg_tx_wr_data(reg_tx_wr_data),
    .tx_wr_ready(tx_wr_ready),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .trk_code_epoch(trk_code_epoch),
    .loop_code_offset(loop_code_offset),
    .seq_track(seq_track),
    .loop_code_lock(loop_code_lock),
    .tx_frame_boundary(tx_frame_boundary),
    .tx_status(tx_status),
    .tx_evt_frame(tx_evt_frame),
    .tx_evt_idle(tx_evt_idle),
    .tx_evt_slot_free(tx_evt_slot_free),
    .tx_chip_on(tx_chip_on),
    .tx_chip_neg(tx_chip_neg),
    .tx_code_chip(tx_code_chip),
    .tx_code_frac(tx_code_frac),
    .tx_code_epoch(tx_code_epoch),
    .tx_slaved(tx_slaved),
    .tx_illegal(tx_illegal)
);

gb_tx_ref_probe probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_tx_ctrl(reg_tx_ctrl),
    .reg_tx_sf(reg_tx_sf),
    .reg_tx_frame_len(reg_tx_frame_len),
    .reg_tx_code_taps(reg_tx_code_taps),
    .reg_tx_code_init(reg_tx_code_init),
    .reg_code_fcw(reg_code_fcw),
    .reg_tx_wr_valid(reg_tx_wr_valid),
    .reg_tx_wr_data(reg_tx_wr_data),
    .tx_wr_ready(tx_wr_ready),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .seq_track(seq_track),
    .loop_code_lock(loop_code_lock),
    .tx_frame_boundary(tx_frame_boundary),
    .tx_status(tx_status),
    .tx_evt_frame(tx_evt_frame),
    .tx_evt_idle(tx_evt_idle),
    .tx_evt_slot_free(tx_evt_slot_free),
    .tx_chip_on(tx_chip_on),
    .tx_chip_neg(tx_chip_neg),
    .tx_code_chip(tx_code_chip),
    .tx_code_frac(tx_code_frac),
    .tx_code_epoch(tx_code_epoch),
    .tx_slaved(tx_slaved),
    .tx_illegal(tx_illegal)
);

// the long runs outside the test list give their own limit as +watchdog=N
initial begin
  longint unsigned limit;
  limit = `GB_TX_WATCHDOG;
  void'($value$plusargs("watchdog=%d", limit));
  repeat (limit) @(posedge clk);
  $fatal(1, "watchdog: test still running after %0d cycles", limit);
end

function automatic int unsigned rnd();
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
endfunction

function automatic void fail(string text);
  test_errors++;
  $error("%s", text);
endfunction

task automatic hard_reset(int cycles = 5);
  #3;
  rst_n = 1'b0;
  reg_tx_wr_valid <= 1'b0;
  repeat (cycles) @(posedge clk);
  #3;
  rst_n = 1'b1;
endtask

// The register block's commit: new active values at the end of a cycle
// with tx_frame_boundary high.
task automatic commit(int sf, int frame_len);
  do @(posedge clk); while (tx_frame_boundary !== 1'b1);
  reg_tx_sf <= 15'(sf);
  reg_tx_frame_len <= 11'(frame_len);
  gb_tx_rx_idle_len(probe.rx, frame_len);
endtask

task automatic set_ctrl(int bit_index, bit value);
  @(posedge clk);
  reg_tx_ctrl[bit_index] <= value;
endtask

// An AOS frame of len bytes with its FECF, written word by word with a free
// cycle between writes as APB leaves one, each write offered only while
// tx_wr_ready is high. The receiver expects it once the last word is in.
task automatic write_frame(int len, int vcid, output int number);
  logic [7:0] bytes[];
  logic [15:0] crc;
  bytes = new[len];
  bytes[0] = 8'h40 | 8'h05;
  bytes[1] = 8'(vcid & 6'h3F);
  for (int i = 2; i < len - 2; i++) bytes[i] = 8'(rnd() >> 8);
  crc = 16'hFFFF;
  for (int i = 0; i < len - 2; i++) begin
    crc ^= {bytes[i], 8'h00};
    for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
  end
  bytes[len-2] = crc[15:8];
  bytes[len-1] = crc[7:0];
  for (int w = 0; w < (len + 3) / 4; w++) begin
    logic [31:0] word;
    word = '0;
    for (int b = 0; b < 4; b++) if (4 * w + b < len) word[8*b+:8] = bytes[4*w+b];
    do @(posedge clk); while (tx_wr_ready !== 1'b1);
    reg_tx_wr_valid <= 1'b1;
    reg_tx_wr_data <= word;
    @(posedge clk);
    reg_tx_wr_valid <= 1'b0;
  end
  foreach (bytes[i]) gb_tx_rx_push_byte(probe.rx, int'(bytes[i]));
  number = gb_tx_rx_push_end(probe.rx);
endtask

task automatic wait_events(int frames, int idles, longint unsigned limit);
  int seen_frames = 0;
  int seen_idles = 0;
  longint unsigned start = cycle;
  while ((seen_frames < frames || seen_idles < idles) && cycle - start < limit) begin
    @(posedge clk);
    if (tx_evt_frame === 1'b1) seen_frames++;
    if (tx_evt_idle === 1'b1) seen_idles++;
  end
  if (seen_frames < frames || seen_idles < idles)
    fail($sformatf("%0d data and %0d idle frames within %0d cycles, %0d and %0d wanted", seen_frames, seen_idles,
                   limit, frames, idles));
endtask

// the whole run against the model and the receiver
task automatic finish_test(int min_data, int min_idle, int waiting = 0);
  int rx = probe.rx;
  repeat (10) @(posedge clk);
  $display("tx probe: %0d cycles, %0d chips, %0d symbols, %0d model mismatches, %0d phase steps off the model",
           tx_checked[0], tx_chips[0], tx_symbols[0], tx_errors[0], tx_phase_jumps[0]);
  $display("receiver: %0d data frames, %0d idle frames, %0d bad frames, %0d missing markers, %0d unexpected",
           gb_tx_rx_count(rx, RX_DATA_OK), gb_tx_rx_count(rx, RX_IDLE_OK), gb_tx_rx_count(rx, RX_FRAME_ERRORS),
           gb_tx_rx_count(rx, RX_ASM_MISSING), gb_tx_rx_count(rx, RX_UNEXPECTED));
  $display("receiver: %0d symbol pairs off the code, %0d symbols with chips that disagree, %0d frames not received",
           gb_tx_rx_count(rx, RX_SYMBOL_ERRORS), tx_chip_errors[0], gb_tx_rx_count(rx, RX_WAITING));
  $display("slave: %0d slaved cycles, %0d steering, largest step offset from the receive rate %0d (bound %0d)",
           tx_slaved_cycles[0], tx_steering_cycles[0], tx_max_offset[0], GB_TX_B);
  if (tx_errors[0] != 0) fail($sformatf("%0d mismatches with the model", tx_errors[0]));
  if (tx_phase_jumps[0] != 0) fail($sformatf("%0d code phase steps that are not the model's step", tx_phase_jumps[0]));
  if (tx_max_offset[0] > GB_TX_B) fail("step more than B from the receive rate in slaved mode");
  if (tx_chip_errors[0] != 0) fail("chips of one symbol disagree after despreading");
  if (gb_tx_rx_count(rx, RX_SYMBOL_ERRORS) != 0) fail("symbol pairs that the encoder cannot give");
  if (gb_tx_rx_count(rx, RX_FRAME_ERRORS) != 0) fail("frames that differ from the frame written or the idle frame");
  if (gb_tx_rx_count(rx, RX_ASM_MISSING) != 0) fail("a frame not followed at once by the next marker");
  if (gb_tx_rx_count(rx, RX_UNEXPECTED) != 0) fail("a data frame that software did not write");
  if (gb_tx_rx_count(rx, RX_WAITING) != waiting)
    fail($sformatf("%0d frames written and not received, %0d expected", gb_tx_rx_count(rx, RX_WAITING), waiting));
  if (gb_tx_rx_count(rx, RX_DATA_OK) < min_data)
    fail($sformatf("%0d data frames received, %0d wanted", gb_tx_rx_count(rx, RX_DATA_OK), min_data));
  if (gb_tx_rx_count(rx, RX_IDLE_OK) < min_idle)
    fail($sformatf("%0d idle frames received, %0d wanted", gb_tx_rx_count(rx, RX_IDLE_OK), min_idle));
  if (test_errors == 0) $display("TEST PASSED");
  else $error("test failed with %0d errors", test_errors);
  $finish;
endtask
