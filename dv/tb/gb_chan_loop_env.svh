// One receive channel and the loop processor, handed over through the search ports

import "DPI-C" function chandle gb_stim_new(int seed, real chip_snr_db, real doppler_hz, real doppler_rate,
                                            real carrier_phase, real code_phase, int sf, int m0, int taps,
                                            int init);
import "DPI-C" function void gb_stim_random_symbols(chandle handle, int count, int seed);
import "DPI-C" function int gb_stim_next_sample(chandle handle);
import "DPI-C" function real gb_stim_true_code_phase(chandle handle);
import "DPI-C" function real gb_stim_true_doppler(chandle handle);
import "DPI-C" function real gb_stim_true_symbol_phase(chandle handle);
import "DPI-C" function void gb_stim_push_symbol(chandle handle, int value);
import "DPI-C" function void gb_stim_delete(chandle handle);

localparam real FS_HZ = 81.92e6;
localparam real HZ_PER_LSB = FS_HZ / 4294967296.0;
localparam int ST_FREQ_ACQ = 1;
localparam int ST_CODE_SEARCH = 2;
localparam int ST_PULL_IN = 4;
localparam int ST_TRACK = 5;
localparam int AGC_SETTLE = 50000;
localparam int SAMPLE_STEP = 1024;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #6.1035 clk = ~clk;

longint cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

// stimulus and sequencer stand-ins
chandle source;
bit source_on = 1'b0;
logic [9:0] adc_data = '0;
logic [7:0] reg_ch_ctrl = '0;
logic [31:0] reg_ch_dop_centre = '0;
logic fqa_upd_valid = 1'b0;
logic srch_slew_valid = 1'b0;
logic [7:0] srch_slew_frac = '0;
logic srch_done = 1'b0;
logic srch_found = 1'b0;
logic [9:0] srch_target_chip = '0;

// channel settings, each open to a plusarg
logic [31:0] reg_trk = REG_TRK;
logic [31:0] reg_loop0 = REG_LOOP0;
logic [31:0] reg_loop1 = REG_LOOP1;
logic [31:0] reg_loop2 = REG_LOOP2;
logic [31:0] reg_limits = REG_LIMITS;
int sf = SF;

always @(posedge clk) adc_data <= source_on ? 10'(gb_stim_next_sample(source)) : 10'd0;

wire ddc_fq_valid;
wire [15:0] ddc_fq_i, ddc_fq_q;
wire [31:0] ddc_doppler_fcw;
wire [63:0] ddc_dop_phase;
wire agc_early_valid, agc_prompt_valid;
wire [3:0] agc_early_i, agc_early_q, agc_prompt_i, agc_prompt_q;
wire trk_chip_valid, trk_code_valid, trk_code_bit, trk_dump_valid, trk_dump_half;
wire [3:0] trk_chip_i, trk_chip_q;
wire [9:0] trk_chip_index, trk_code_chip;
wire [23:0] trk_early_i, trk_early_q, trk_prompt_i, trk_prompt_q, trk_late_i, trk_late_q;
wire [31:0] trk_code_frac, trk_code_epoch;
wire sym_boundary, sym_valid;
wire [2:0] sym_soft, seq_state;
wire seq_fll_req, seq_srch_req, seq_weak_req, seq_abort, seq_track, seq_srst, seq_illegal;
wire [191:0] rx_ch_ro;
wire [5:0] rx_cnt_evt;
wire [7:0] rx_irq_evt;
wire loop_dop_wr_valid, loop_code_valid, loop_code_lock, loop_carr_lock, loop_abort_ack;
wire [31:0] loop_dop_word, loop_code_offset;
wire loop_illegal, loop_fault;

gb_rx_chan #(
    .WEAK_EN(0)
) u_chan (
    .clk(clk),
    .rst_n(rst_n),
    .adc_data(adc_data),
    .reg_if_fcw(REG_IF_FCW_RST),
    .reg_code_fcw(REG_CODE_FCW_RST),
    .reg_ch_ctrl(reg_ch_ctrl),
    .reg_commit_apply(1'b0),
    .reg_ch_sf(32'(sf)),
    .reg_ch_code_taps(REG_CH_CODE_TAPS_RST),
    .reg_ch_code_init(REG_CH_CODE_INIT_RST),
    .reg_ch_fll((REG_CH_FLL_RST & ~32'h0000_F000) | (32'd1 << FLL_LOCK_COUNT_LSB)),
    .reg_ch_agc(REG_CH_AGC_RST),
    .reg_ch_trk(reg_trk),
    .reg_ch_limits(reg_limits),
    .reg_ch_dop_centre(reg_ch_dop_centre),
    .reg_ch_weak_en(1'b0),
    .core_abort_ack(loop_abort_ack),
    .core_fault(1'b0),
    .fqa_dop_add_valid(1'b0),
    .fqa_dop_delta(32'd0),
    .fqa_upd_valid(fqa_upd_valid),
    .fqa_upd_in_bound(1'b1),
    .loop_dop_wr_valid(loop_dop_wr_valid),
    .loop_dop_word(loop_dop_word),
    .loop_code_valid(loop_code_valid),
    .loop_code_offset(loop_code_offset),
    .loop_code_lock(loop_code_lock),
    .loop_carr_lock(loop_carr_lock),
    .srch_grant(1'b0),
    .srch_code_req(1'b0),
    .srch_code_start(10'd0),
    .srch_slew_valid(srch_slew_valid),
    .srch_slew_frac(srch_slew_frac),
    .srch_done(srch_done),
    .srch_found(srch_found),
    .srch_target_chip(srch_target_chip),
    .srch_target_frac(8'd0),
    .weak_grant(1'b0),
    .weak_done(1'b0),
    .weak_found(1'b0),
    .weak_target_chip(10'd0),
    .weak_target_frac(8'd0),
    .weak_dop_word(32'd0),
    .weak_dop_set_valid(1'b0),
    .weak_dop_set_word(32'd0),
    .vit_node_lock(1'b0),
    .fsy_lock(1'b0),
    .fsy_polarity(1'b0),
    .fsy_evt_frame_ok(1'b0),
    .fsy_evt_crc_fail(1'b0),
    .fsy_evt_hdr_fail(1'b0),
    .fsy_evt_drop_slot(1'b0),
    .fsy_evt_drop_lock(1'b0),
    .fsy_evt_drop_fail(1'b0),
    .dma_evt_record(1'b0),
    .dma_evt_drop(1'b0),
    .dma_evt_error(1'b0),
    .ddc_fq_valid(ddc_fq_valid),
    .ddc_fq_i(ddc_fq_i),
    .ddc_fq_q(ddc_fq_q),
    .ddc_doppler_fcw(ddc_doppler_fcw),
    .ddc_dop_phase(ddc_dop_phase),
    .agc_early_valid(agc_early_valid),
    .agc_early_i(agc_early_i),
    .agc_early_q(agc_early_q),
    .agc_prompt_valid(agc_prompt_valid),
    .agc_prompt_i(agc_prompt_i),
    .agc_prompt_q(agc_prompt_q),
    .trk_chip_valid(trk_chip_valid),
    .trk_chip_i(trk_chip_i),
    .trk_chip_q(trk_chip_q),
    .trk_chip_index(trk_chip_index),
    .trk_code_valid(trk_code_valid),
    .trk_code_bit(trk_code_bit),
    .trk_dump_valid(trk_dump_valid),
    .trk_dump_half(trk_dump_half),
    .trk_early_i(trk_early_i),
    .trk_early_q(trk_early_q),
    .trk_prompt_i(trk_prompt_i),
    .trk_prompt_q(trk_prompt_q),
    .trk_late_i(trk_late_i),
    .trk_late_q(trk_late_q),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .trk_code_epoch(trk_code_epoch),
    .sym_boundary(sym_boundary),
    .sym_valid(sym_valid),
    .sym_soft(sym_soft),
    .seq_state(seq_state),
    .seq_fll_req(seq_fll_req),
    .seq_srch_req(seq_srch_req),
    .seq_weak_req(seq_weak_req),
    .seq_abort(seq_abort),
    .seq_track(seq_track),
    .seq_srst(seq_srst),
    .seq_illegal(seq_illegal),
    .rx_ch_ro(rx_ch_ro),
    .rx_cnt_evt(rx_cnt_evt),
    .rx_irq_evt(rx_irq_evt)
);

gb_loop #(
    .NCH(1)
) u_loop (
    .clk(clk),
    .rst_n(rst_n),
    .reg_loop0(reg_loop0),
    .reg_loop1(reg_loop1),
    .reg_loop2(reg_loop2),
    .seq_state(seq_state),
    .seq_abort(seq_abort),
    .reg_sf(15'(sf)),
    .reg_dump_len(reg_trk[TRK_DUMP_LEN_LSB+:10]),
    .ddc_doppler_fcw(ddc_doppler_fcw),
    .trk_dump_valid(trk_dump_valid),
    .trk_dump_half(trk_dump_half),
    .trk_early_i(trk_early_i),
    .trk_early_q(trk_early_q),
    .trk_prompt_i(trk_prompt_i),
    .trk_prompt_q(trk_prompt_q),
    .trk_late_i(trk_late_i),
    .trk_late_q(trk_late_q),
    .loop_dop_wr_valid(loop_dop_wr_valid),
    .loop_dop_word(loop_dop_word),
    .loop_code_valid(loop_code_valid),
    .loop_code_offset(loop_code_offset),
    .loop_code_lock(loop_code_lock),
    .loop_carr_lock(loop_carr_lock),
    .loop_abort_ack(loop_abort_ack),
    .loop_illegal(loop_illegal),
    .loop_fault(loop_fault)
);

int errors = 0;

task automatic fail(string msg);
  errors++;
  if (errors < 20) $error("%s (cycle %0d)", msg, cycle);
endtask

always @(posedge clk) if (rst_n && (seq_illegal || loop_illegal)) fail("illegal state without an upset");

bit verbose = 1'b0;
real chip_snr_db = CHIP_SNR_DB;

// +verbose lists every loop update, and other plusargs override the settings
initial begin
  verbose = $test$plusargs("verbose");
  void'($value$plusargs("snr=%f", chip_snr_db));
  void'($value$plusargs("trk=%h", reg_trk));
  void'($value$plusargs("loop0=%h", reg_loop0));
  void'($value$plusargs("loop1=%h", reg_loop1));
  void'($value$plusargs("loop2=%h", reg_loop2));
  void'($value$plusargs("limits=%h", reg_limits));
  void'($value$plusargs("sf=%d", sf));
end

always @(negedge clk)
  if (verbose && source_on && loop_dop_wr_valid)
    $display("cycle %0d: state %0d locks %b%b, Doppler error %0.1f Hz, code error %0.3f chip", cycle, seq_state,
             loop_code_lock, loop_carr_lock, doppler_error_hz(), code_error_chips());

function automatic real wrap_chips(real x);
  while (x > 511.5) x -= 1023.0;
  while (x <= -511.5) x += 1023.0;
  return x;
endfunction

// The Doppler word holds the alias, which is minus the RF Doppler.
function automatic real doppler_error_hz();
  return -real'($signed(ddc_doppler_fcw)) * HZ_PER_LSB - gb_stim_true_doppler(source);
endfunction

function automatic real code_error_chips();
  return wrap_chips(gb_stim_true_code_phase(source) - real'(trk_code_chip) -
                    real'(trk_code_frac) / 4294967296.0);
endfunction

task automatic cycles(int n);
  repeat (n) @(posedge clk);
  #1;
endtask

task automatic wait_for(string what, int state, longint limit);
  longint start = cycle;
  while (int'(seq_state) != state) begin
    if (cycle - start > limit) begin
      fail($sformatf("no %s within %0d cycles", what, limit));
      return;
    end
    cycles(1);
  end
endtask

// wait until the prompt code fraction lies in [lo, hi) chip
task automatic wait_fraction(real lo, real hi);
  real f;
  do begin
    cycles(1);
    f = real'(trk_code_frac) / 4294967296.0;
  end while (f < lo || f >= hi);
endtask

// Symbol phase of the stimulus moved back by the handoff error, so that data
// transitions fall on the chip boundaries of the local code after the handoff
function automatic real aligned_symbol_phase(real code_offset);
  real phase = gb_stim_true_symbol_phase(source) - code_offset;
  while (phase < 0.0) phase += real'(sf);
  while (phase >= real'(sf)) phase -= real'(sf);
  return phase;
endfunction

// Position of a data transition among symbol sync's chips after the handoff
// slew, if the handoff request went out now, at 0.3 chip. The chip in
// progress at the request is the first one that symbol sync counts in
// PULL_IN, and the slew starts a new chip in the middle of one, so the count
// runs one chip further after it and PLACE_LEAD is -1.3 chip.
// The tests that place transitions confirm it at a sym_boundary.
localparam real PLACE_LEAD = -1.3;

function automatic int place_position(real code_offset);
  int position = int'($floor(real'(sf) - aligned_symbol_phase(code_offset) - PLACE_LEAD + 0.5));
  return ((position % sf) + sf) % sf;
endfunction

// Enter PULL_IN with the carrier residual_hz and the code code_offset chip
// off the stimulus, through a frequency lock at the centre word and a found
// search. The fraction goes in forward steps of at most a quarter chip, each
// just after a prompt chip boundary, so that no grid's chip number moves.
// The whole-chip slew takes effect 352 cycles (13.19 chips) after its
// request, so we request it at 0.3 chip to land it mid-chip. A slew strobe
// next to a chip boundary would give two despread chips closer than 4 cycles.
//
// With place_at set, the request also waits whole chips until the data
// transitions, moved back by code_offset, will fall at the start of chip
// place_at of symbol sync's symbols after the slew (see place_position).
task automatic hand_over(real code_offset, int place_at = -1);
  real error;
  int left;
  int whole;
  wait_for("FREQ_ACQ", ST_FREQ_ACQ, 100);
  cycles(AGC_SETTLE);
  fqa_upd_valid = 1'b1;
  cycles(1);
  fqa_upd_valid = 1'b0;
  wait_for("CODE_SEARCH", ST_CODE_SEARCH, 100);
  while (!seq_srch_req) cycles(1);

  error = code_error_chips() - code_offset;
  left = int'($floor((error - $floor(error)) * 256.0 + 0.5)) % 256;
  while (left > 0) begin
    wait_fraction(0.05, 0.15);
    srch_slew_valid = 1'b1;
    srch_slew_frac = 8'(left > 64 ? 64 : left);
    left -= int'(srch_slew_frac);
    cycles(1);
    srch_slew_valid = 1'b0;
  end
  cycles(400);

  wait_fraction(0.27, 0.33);
  if (place_at >= 0)
    while (place_position(code_offset) != place_at) begin
      wait_fraction(0.5, 0.6);
      wait_fraction(0.27, 0.33);
    end
  error = code_error_chips() - code_offset;
  whole = int'($floor(error + 0.5));
  srch_done = 1'b1;
  srch_found = 1'b1;
  srch_target_chip = 10'((int'(trk_code_chip) + whole + 1023) % 1023);
  cycles(1);
  srch_done  = 1'b0;
  srch_found = 1'b0;
  wait_for("PULL_IN", ST_PULL_IN, 100);
endtask
