// Telecommand part of the top-level testbenches, included after gb_top_env.svh

import gb_tc_model_pkg::gbt_stream_new;
import gb_tc_model_pkg::gbt_invert;
import gb_tc_model_pkg::gbt_idle;
import gb_tc_model_pkg::gbt_cltu;
import gb_tc_model_pkg::gbt_flip;
import gb_tc_model_pkg::gbt_length;
import gb_tc_model_pkg::gbt_sent_codeblocks;
import gb_tc_model_pkg::gbt_sent_octet;
import gb_tc_model_pkg::gbt_sent_position;
import gb_tc_model_pkg::gbt_self_test;
import gb_tc_stim_pkg::gbt_stim_source;

localparam real TC_SAMPLE_HZ = 81.92e6;
localparam real TC_CHIP_HZ = 3.069e6;
localparam real TC_RF_HZ = 2.2e9;
localparam int TC_CB_OCTETS = 7;
localparam int TC_STATE_TRACK = 5;

// A channel's uplink: its stream and the timing of the source that sends
// it, so that the bit on air can be found from the cycle.
typedef struct {
  int stream;
  real code_phase;
  real doppler;
  int sf;
  int m0;
  longint unsigned start;
} tc_uplink_t;

tc_uplink_t uplink[2] = '{'{stream: -1, default: 0}, '{stream: -1, default: 0}};
bit tc_used[2];

function automatic chandle make_tc_source(int ch, int stream, int seed, real chip_snr_db, real doppler_hz,
                                          real code_phase, int sf, int m0);
  chandle h;
  h = gb_stim_new(seed, chip_snr_db, doppler_hz, 0.0, 0.25, code_phase, sf, m0, REG_CH_CODE_TAPS_RST,
                  REG_CH_CODE_INIT_RST);
  gbt_stim_source(h, stream);
  uplink[ch].stream = stream;
  uplink[ch].code_phase = code_phase;
  uplink[ch].doppler = doppler_hz;
  uplink[ch].sf = sf;
  uplink[ch].m0 = m0;
  uplink[ch].start = cycle;
  tc_used[ch] = 1'b1;
  return h;
endfunction

// stream index of the bit on air
function automatic int bit_on_air(int ch);
  real t = real'(cycle - uplink[ch].start) / TC_SAMPLE_HZ;
  real chip = uplink[ch].code_phase + TC_CHIP_HZ * t + TC_CHIP_HZ / TC_RF_HZ * uplink[ch].doppler * t;
  return int'($floor((chip - real'(uplink[ch].m0)) / real'(uplink[ch].sf)));
endfunction

// Idle from the end of the stream to some bits ahead of the one on air, so
// that what is added next is sent in full. The idle added is the idle that
// the source already sends past the end.
function automatic int extend_stream(int ch, int lead_bits = 48);
  int target = bit_on_air(ch) + lead_bits;
  int length = gbt_length(uplink[ch].stream);
  if (target > length) gbt_idle(uplink[ch].stream, target - length);
  return gbt_length(uplink[ch].stream);
endfunction

// a CLTU of seeded octets, its first codeblock in the stream's list
function automatic int send_cltu(int ch, int octets, int seed, bit randomize, bit invert = 1'b0);
  int first = gbt_sent_codeblocks(uplink[ch].stream);
  if (gbt_length(uplink[ch].stream) < bit_on_air(ch) + 4)
    fail($sformatf("channel %0d: a CLTU added at stream bit %0d, behind bit %0d on air", ch,
                   gbt_length(uplink[ch].stream), bit_on_air(ch)));
  gbt_invert(uplink[ch].stream, invert);
  void'(gbt_cltu(uplink[ch].stream, octets, seed, randomize));
  gbt_invert(uplink[ch].stream, 1'b0);
  return first;
endfunction

function automatic int codeblock_bit(int ch, int codeblock, int position);
  return gbt_sent_position(uplink[ch].stream, codeblock) + position;
endfunction

// CH_SF with the link words
function automatic logic [31:0] tc_sf_word(int sf, bit sec, bit derand, bit tol, bit mode = 1'b1,
                                           int sym_passes = -1);
  return sf_word(sf, sym_passes) | (32'(mode) << SF_TC_MODE) | (32'(sec) << SF_TC_SEC) | (32'(derand) << SF_TC_DERAND) |
      (32'(tol) << SF_TC_START_TOL);
endfunction

task automatic tc_config(int ch, int sf, bit sec, bit derand, bit tol, int sym_passes = -1);
  channel_config(ch, sf, 16, ch + 1);
  apb.write(ch_reg(ch, REG_CH_SF), tc_sf_word(sf, sec, derand, tol, 1'b1, sym_passes));
endtask

// a new link word or rate, applied by a commit
task automatic tc_commit(int ch, logic [31:0] sf_value);
  apb.write(ch_reg(ch, REG_CH_SF), sf_value);
  apb.write(ch_reg(ch, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
endtask

bit ring_ready[2];

task automatic tc_ring_setup(int ring, logic [31:0] base, logic [31:0] size, int link = -1);
  ring_setup(ring, base, size, link);
  ring_ready[ring] = 1'b1;
endtask

// one telecommand record: header, padding and bursts here, status and payload in the checker
function automatic void check_tc_record(int ring, logic [31:0] offset, int chan);
  logic [31:0] word0 = ring_word(ring, offset);
  logic [31:0] status = ring_word(ring, offset + 4);
  int len = int'(word0[15:0]);
  int bytes;
  byte unsigned octets[$];

  if (word0 !== (32'(gbm_rec_header(len, ring, ring_seq[ring])) | (32'h1 << REC_HDR_TC)))
    fail($sformatf("ring %0d record %0d: header 0x%08h, expected a telecommand record of %0d octets, sequence %0d",
                   ring, ring_records[ring], word0, len, ring_seq[ring] & 255));
  if (len < TC_CB_OCTETS || len > TC_CB_OCTETS * TC_PIECE_CB_MAX || len % TC_CB_OCTETS != 0) begin
    fail($sformatf("ring %0d: telecommand record of %0d octets", ring, len));
    return;
  end
  if (int'(status[TC_STATUS_CHAN]) != chan || !status[TC_STATUS_MARK])
    fail($sformatf("ring %0d record %0d: status 0x%08h, channel %0d expected with the mark", ring,
                   ring_records[ring], status, chan));
  bytes = gbm_rec_size(len);
  for (int k = 0; k < len; k++) octets.push_back(ring_byte(ring, offset + 8 + k));
  for (int k = len; k < bytes - 8; k++)
    if (ring_byte(ring, offset + 8 + k) !== 8'h00) fail($sformatf("ring %0d: padding byte %0d not zero", ring, k));
  gb_tc_deliver_pkg::memory_record(chan, status, octets);
  check_record_bursts(ring, offset, bytes);
  ring_seq[ring]++;
  ring_records[ring]++;
endfunction

// every record up to the write pointer, frames and telecommand alike
task automatic tc_ring_drain(int ring, int chan);
  logic [31:0] wptr;
  apb.read(ring_reg(ring, REG_RING_WPTR), wptr);
  while (ring_rptr[ring] != wptr) begin
    logic [31:0] word0 = ring_word(ring, ring_rptr[ring]);
    int len = int'(word0[15:0]);
    if (word0[REC_HDR_TC]) check_tc_record(ring, ring_rptr[ring], chan);
    else check_record(ring, ring_rptr[ring], chan);
    if (len < TC_CB_OCTETS || len > 1024) begin
      ring_rptr[ring] = wptr;
      break;
    end
    ring_rptr[ring] = (ring_rptr[ring] + 32'(gbm_rec_size(len))) % ring_size[ring];
  end
  apb.write(ring_reg(ring, REG_RING_RPTR), ring_rptr[ring]);
endtask

// Rings that the testbench reads as it goes. A test that fills a ring on
// purpose clears its bit.
bit ring_read_on[2] = '{1'b1, 1'b1};
logic [31:0] tc_last_status[2] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF};

task automatic tc_poll_once();
  for (int c = 0; c < NCH; c++) begin
    logic [31:0] status;
    apb.read(ch_reg(c, REG_CH_STATUS), status);
    if (status[15:0] !== tc_last_status[c][15:0]) begin
      $display("cycle %0d: channel %0d status 0x%04h, state %0d, decoding %0d", cycle, c, status[15:0], status[2:0],
               status[CH_STATUS_TC_DECODE]);
      tc_last_status[c] = status;
    end
    if (ring_read_on[c] && ring_ready[c]) tc_ring_drain(c, c);
  end
endtask

// run for a number of cycles, reading the rings as software would
task automatic tc_run(longint unsigned cycles, int unsigned poll = 20000);
  longint unsigned stop = cycle + cycles;
  while (cycle < stop) begin
    repeat (poll < stop - cycle ? poll : stop - cycle) @(posedge clk);
    tc_poll_once();
  end
endtask

// TRACK with symbol lock, reading the rings meanwhile
task automatic wait_tc_lock(int ch, longint unsigned limit, output bit reached, input int unsigned poll = 5000);
  longint unsigned stop = cycle + limit;
  logic [31:0] status;
  reached = 1'b0;
  while (cycle < stop) begin
    repeat (poll) @(posedge clk);
    tc_poll_once();
    apb.read(ch_reg(ch, REG_CH_STATUS), status);
    if (int'(status[2:0]) == TC_STATE_TRACK && status[CH_STATUS_SYM_LOCK]) begin
      reached = 1'b1;
      return;
    end
  end
  fail($sformatf("channel %0d: no TRACK with symbol lock within %0d cycles", ch, limit));
endtask

// until the bit on air has passed the end of the stream and the decoder's
// work and the DMA are done
task automatic wait_sent(int ch, int after_bits = 80);
  while (bit_on_air(ch) < gbt_length(uplink[ch].stream) + after_bits) tc_run(20000);
  tc_run(60000);
endtask

// The records of a CLTU against what was sent: its codeblocks' octets in
// order, the pieces it must take, the corrected count, the last flag and
// the cause. A CLTU cut short delivers the first `delivered` codeblocks.
task automatic expect_cltu(int ch, int cltu, int first, int sent, int cause, int corrected = 0,
                           int delivered = -1, bit last = 1'b1, int stream = -1);
  gb_tc_deliver_pkg::piece_t pieces[$];
  int octet = 0;
  int count = 0;
  int corr = 0;
  string what = $sformatf("channel %0d CLTU %0d", ch, cltu);
  if (delivered < 0) delivered = sent;
  if (stream < 0) stream = uplink[ch].stream;
  void'(gb_tc_deliver_pkg::cltu_records(ch, cltu, pieces));
  if (pieces.size() != (delivered + TC_PIECE_CB_MAX - 1) / TC_PIECE_CB_MAX) begin
    fail($sformatf("%s: %0d records, %0d expected for %0d codeblocks", what, pieces.size(),
                   (delivered + TC_PIECE_CB_MAX - 1) / TC_PIECE_CB_MAX, delivered));
    return;
  end
  for (int i = 0; i < pieces.size(); i++) begin
    logic [31:0] status = pieces[i].status;
    bit is_last = i == pieces.size() - 1;
    if (int'(status[TC_STATUS_PIECE_LSB+:4]) != (i & 15) || status[TC_STATUS_LAST] != (is_last && last) ||
        int'(status[TC_STATUS_CAUSE_LSB+:3]) != ((is_last && last) ? cause : 0))
      fail($sformatf("%s piece %0d: status 0x%08h, last %0d and cause %0d expected", what, i, status,
                     is_last && last, (is_last && last) ? cause : 0));
    count += int'(status[7:0]);
    corr += int'(status[TC_STATUS_CORR_LSB+:8]);
    for (int k = 0; k < pieces[i].octets.size(); k++) begin
      int cb = first + octet / TC_CB_OCTETS;
      int sent_octet = gbt_sent_octet(stream, cb, octet % TC_CB_OCTETS);
      if (int'(pieces[i].octets[k]) != sent_octet) begin
        fail($sformatf("%s: octet %0d is 0x%02h, 0x%02h was sent", what, octet, pieces[i].octets[k], sent_octet));
        return;
      end
      octet++;
    end
  end
  if (count != delivered) fail($sformatf("%s: %0d codeblocks delivered, %0d expected", what, count, delivered));
  if (corr != corrected) fail($sformatf("%s: %0d corrected codeblocks, %0d expected", what, corr, corrected));
endtask

// end cause of a CLTU's last record
function automatic int cltu_cause(int ch, int cltu);
  gb_tc_deliver_pkg::piece_t pieces[$];
  if (gb_tc_deliver_pkg::cltu_records(ch, cltu, pieces) == 0) return -1;
  return int'(pieces[$].status[TC_STATUS_CAUSE_LSB+:3]);
endfunction

// until the decoder has accepted a number of codeblocks since the hard reset
task automatic wait_accepted(int ch, int count, longint unsigned limit = 40000000);
  longint unsigned stop = cycle + limit;
  while (gb_tc_deliver_pkg::seen_cb_ok[ch] < count && cycle < stop) @(posedge clk);
  if (gb_tc_deliver_pkg::seen_cb_ok[ch] < count)
    fail($sformatf("channel %0d: %0d codeblocks accepted, %0d awaited", ch, gb_tc_deliver_pkg::seen_cb_ok[ch], count));
endtask

// polarity of a CLTU's records
function automatic int cltu_invert(int ch, int cltu);
  gb_tc_deliver_pkg::piece_t pieces[$];
  if (gb_tc_deliver_pkg::cltu_records(ch, cltu, pieces) == 0) return -1;
  return int'(pieces[0].status[TC_STATUS_INVERT]);
endfunction

localparam logic [7:0] tc_counter_regs[6] = '{
    REG_CH_CNT_TC_CLTU, REG_CH_CNT_TC_CB_OK, REG_CH_CNT_TC_CB_CORR, REG_CH_CNT_TC_CB_REJ, REG_CH_CNT_TC_ABANDON,
    REG_CH_CNT_TC_EMPTY
};

task automatic read_tc_counters(int ch, output int counters[6]);
  logic [31:0] data;
  foreach (tc_counter_regs[i]) begin
    apb.read(ch_reg(ch, tc_counter_regs[i]), data);
    counters[i] = int'(data);
  end
endtask

task automatic expect_tc_counters(int ch, int cltu, int ok, int corr, int rej, int abandon, int empty);
  int counters[6];
  int expected[6] = '{cltu, ok, corr, rej, abandon, empty};
  read_tc_counters(ch, counters);
  if (counters != expected)
    fail($sformatf("channel %0d: counters CLTU %0d, OK %0d, CORR %0d, REJ %0d, ABANDON %0d, EMPTY %0d; expected %0d %0d %0d %0d %0d %0d",
                   ch, counters[0], counters[1], counters[2], counters[3], counters[4], counters[5], cltu, ok, corr,
                   rej, abandon, empty));
endtask

// the delivery check of every channel that ran the decoder
task automatic tc_check_now();
  for (int c = 0; c < NCH; c++) begin
    int counters[6];
    logic [31:0] drops;
    if (!tc_used[c]) continue;
    if (ring_ready[c]) tc_ring_drain(c, c);
    read_tc_counters(c, counters);
    apb.read(REG_RING_DROP0 + 12'(4 * c), drops);
    gb_tc_deliver_pkg::final_check(c, counters, int'(drops));
  end
endtask

task automatic tc_finish();
  tc_check_now();
  test_errors += gb_tc_deliver_pkg::errors;
  finish_test();
endtask
