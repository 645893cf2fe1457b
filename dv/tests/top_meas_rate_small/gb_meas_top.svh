// Measurement-record checks of the top-level tests, included after gb_top_env.svh
import gb_meas_tx_top_pkg::*;
import gb_meas_ref_pkg::*;
import gb_tx_ref_pkg::*;

localparam real FS_HZ = 81.92e6;
localparam real TWO32_REAL = 4294967296.0;
localparam int STATE_TRACK = 5;

// stimulus of each channel, for the truth at the pins
int chan_key[2] = '{10'h3FF, 10'h155};
real chan_dop_hz[2] = '{0.0, 0.0};
real chan_dop_rate[2] = '{0.0, 0.0};
longint src_index[2] = '{-1, -1};
bit chan_signal[2] = '{1'b1, 1'b1};
int src_gen[2] = '{0, 0};

// record checks
real code_bound_chips = 0.125;
real carrier_bound_cycles = 0.15;
logic [31:0] meas_rptr = 0;
int meas_records_checked = 0;
int meas_records_tracking = 0;
int meas_record_errors = 0;
int meas_expect_seq = 1;
int meas_ring_seq = 0;
logic [31:0] meas_prev[MEAS_WORDS];
bit meas_have_prev = 1'b0;
longint meas_period_expected = 0;
int meas_carrier_pairs = 0;
// set while every TX_COH_* word holds its reset value, so the carrier words
// of a record must be 0
bit meas_coh_reset = 1'b1;
int meas_code_pairs = 0;
real meas_worst_code = 0.0;
real meas_worst_carrier = 0.0;
int meas_slips = 0;
logic [31:0] meas_words[$];

function automatic void meas_fail(string text);
  meas_record_errors++;
  fail(text);
endfunction

// truth of the sample on the pins in every core cycle
always @(negedge clk) begin
  for (int c = 0; c < NCH; c++) begin
    if (source_on[c]) begin
      int slot;
      real t;
      src_index[c]++;
      slot = int'(core_cycle % HIST);
      t = real'(src_index[c]) / FS_HZ;
      truth_code[c][slot] = gb_model_pkg::gb_stim_true_code_phase(source[c]);
      truth_dop[c][slot] = chan_dop_hz[c] * t + 0.5 * chan_dop_rate[c] * t * t;
      truth_valid[c][slot] = rst_n && chan_signal[c];
      truth_gen[c][slot] = src_gen[c];
    end
  end
end

// a new generator on channel c from the next sample on, with or without a signal
task automatic swap_source(int c, chandle h, real doppler_hz, real doppler_rate, bit signal = 1'b1);
  @(negedge clk);
  source[c] = h;
  chan_signal[c] = signal;
  source_on[c] = 1'b1;
  src_index[c] = -1;
  src_gen[c]++;
  chan_dop_hz[c] = doppler_hz;
  chan_dop_rate[c] = doppler_rate;
endtask

task automatic meas_ring_setup(logic [31:0] base, logic [31:0] size);
  ring_setup(RING_MEAS, base, size, -1);
  meas_rptr = 0;
  meas_ring_seq = 0;
endtask

// after a hard reset the latch numbers its records from 1 again
function automatic void meas_after_reset();
  meas_expect_seq = 1;
  meas_have_prev = 1'b0;
endfunction

// the snapshot over APB, read until MEAS_SEQ is the same before and after
task automatic meas_snapshot(output logic [31:0] w[MEAS_WORDS]);
  logic [31:0] seq_first;
  logic [31:0] seq_second;
  do begin
    apb.read(REG_MEAS_SEQ, seq_first);
    for (int i = 0; i < 16; i++) apb.read(REG_MEAS_SNAP0 + 12'(4 * i), w[i]);
    for (int i = 16; i < MEAS_WORDS; i++) apb.read(REG_MEAS_SNAP16 + 12'(4 * (i - 16)), w[i]);
    apb.read(REG_MEAS_SEQ, seq_second);
  end while (seq_first !== seq_second);
  if (w[MREC_SEQ] !== seq_first) fail($sformatf("snapshot word 15 is %0d, MEAS_SEQ %0d", w[MREC_SEQ], seq_first));
endtask

// An APB write whose setup cycle follows the next clock edge. It returns
// the core cycle of its access cycle.
task automatic write_at_next_edge(logic [11:0] addr, logic [31:0] data, output longint unsigned access);
  @(negedge clk);
  access = core_cycle + 2;
  apb.write(addr, data);
endtask

function automatic real wrap_half(real x, real span);
  while (x > span / 2.0) x -= span;
  while (x <= -span / 2.0) x += span;
  return x;
endfunction

// one record against the channels' phase outputs of its sample, bit for
// bit, and against the stimulus in TRACK
function automatic void check_meas_payload(logic [31:0] w[MEAS_WORDS]);
  longint unsigned t;
  int slot;
  t = {w[1][15:0], w[0]};
  slot = int'(t % HIST);
  meas_records_checked++;

  if (int'(w[MREC_SEQ][15:0]) != (meas_expect_seq & 16'hFFFF))
    meas_fail($sformatf("record of sample %0d: sequence %0d, %0d expected", t, w[MREC_SEQ][15:0],
                        meas_expect_seq & 16'hFFFF));
  meas_expect_seq = int'(w[MREC_SEQ][15:0]) + 1;
  if (w[1][31:19] != 0 || w[1][18:16] == 0) meas_fail($sformatf("record of sample %0d: word 1 0x%08h", t, w[1]));

  for (int c = 0; c < 2; c++) begin
    int base = MREC_CH0 + MREC_CH_WORDS * c;
    if (c >= NCH) begin
      for (int k = 0; k < MREC_CH_WORDS; k++)
        if (w[base+k] != 0) meas_fail($sformatf("record of sample %0d: absent channel word %0d 0x%08h", t, k,
                                                w[base+k]));
    end else begin
      int id = probe_of_key(chan_key[c]);
      chan_snap_t s;
      logic [31:0] phase_word;
      if (id < 0) begin
        meas_fail($sformatf("no phase probe for channel %0d", c));
        continue;
      end
      if (hist_cycle[id][slot] != t) begin
        meas_fail($sformatf("record of sample %0d of channel %0d is older than the history", t, c));
        continue;
      end
      s = hist[id][slot];
      phase_word = {1'b1, s.srst, s.frame_lock & ~s.srst, s.carr_lock & ~s.srst, s.code_lock & ~s.srst, s.state,
                    s.frac[31:24], 6'd0, s.chip};
      if (w[base] !== s.epoch || w[base+1] !== phase_word || w[base+2] !== s.dop_phase[63:32] ||
          w[base+3] !== s.dop_phase[31:0] || w[base+4] !== s.dop_word)
        meas_fail($sformatf({"record of sample %0d, channel %0d: %08h %08h %08h %08h %08h, the channel shows ",
                             "%08h %08h %08h %08h %08h"}, t, c, w[base], w[base+1], w[base+2], w[base+3],
                            w[base+4], s.epoch, phase_word, s.dop_phase[63:32], s.dop_phase[31:0], s.dop_word));

      // code phase against the stimulus in TRACK
      if (s.state == STATE_TRACK && !s.srst && truth_valid[c][slot]) begin
        real err;
        err = wrap_half(real'(w[base+1][9:0]) + real'(w[base+1][23:16]) / 256.0 - truth_code[c][slot], 1023.0);
        meas_records_tracking++;
        if ((err < 0 ? -err : err) > meas_worst_code) meas_worst_code = err < 0 ? -err : err;
        if (err > code_bound_chips || err < -code_bound_chips)
          meas_fail($sformatf("record of sample %0d, channel %0d: code phase %0.4f chip from the stimulus", t, c,
                              err));
      end

      // phase advance since the last record, both in TRACK on one generator
      if (meas_have_prev) begin
        longint unsigned t0 = {meas_prev[1][15:0], meas_prev[0]};
        int slot0 = int'(t0 % HIST);
        logic [31:0] p0 = meas_prev[base+1];
        if (t0 < t && t - t0 < HIST && p0[26:24] == 3'(STATE_TRACK) && s.state == STATE_TRACK &&
            truth_valid[c][slot0] && truth_valid[c][slot] && !s.srst) begin
          longint d_int;
          real d_meas;
          real d_true;
          real err;
          bit same_source;
          same_source = truth_gen[c][slot0] == truth_gen[c][slot];
          d_int = longint'({w[base+2], w[base+3]} - {meas_prev[base+2], meas_prev[base+3]});
          d_meas = real'(d_int) / TWO32_REAL;
          d_true = -(truth_dop[c][slot] - truth_dop[c][slot0]);
          if (same_source) begin
            err = wrap_half(d_meas - d_true, 0.5);
            if (wrap_half(d_meas - d_true, 1.0) > 0.25 || wrap_half(d_meas - d_true, 1.0) < -0.25) meas_slips++;
            meas_carrier_pairs++;
            if ((err < 0 ? -err : err) > meas_worst_carrier) meas_worst_carrier = err < 0 ? -err : err;
            if (err > carrier_bound_cycles || err < -carrier_bound_cycles)
              meas_fail($sformatf("records of samples %0d and %0d, channel %0d: Doppler phase advanced %0.4f cycles, the stimulus %0.4f",
                                  t0, t, c, d_meas, d_true));
          end
          meas_code_pairs++;
        end
      end
    end
  end

  // return-link fields against the modulator's outputs of the same cycle
  if (tx_hist_cycle[slot] == t) begin
    logic [31:0] tx_word = {tx_hist_slaved[slot], 7'd0, tx_hist_frac[slot][31:24], 6'd0, tx_hist_chip[slot]};
    if (w[MREC_TX_PHASE] !== tx_word || w[MREC_TX_EPOCH] !== tx_hist_epoch[slot])
      meas_fail($sformatf("record of sample %0d: return link %08h %08h, the modulator shows %08h %08h", t,
                          w[MREC_TX_PHASE], w[MREC_TX_EPOCH], tx_word, tx_hist_epoch[slot]));
  end else begin
    meas_fail($sformatf("record of sample %0d: no return-link history for it", t));
  end

  // carrier fields against the carrier unit's outputs of the same cycle
  if (car_hist_cycle[slot] == t) begin
    if (w[MREC_CARR_PHASE] !== car_hist_phase[slot] || w[MREC_CARR_WORD] !== car_hist_word[slot] ||
        w[MREC_CARR_STATE] !== car_hist_state[slot])
      meas_fail($sformatf("record of sample %0d: carrier %08h %08h %08h, the carrier shows %08h %08h %08h", t,
                          w[MREC_CARR_PHASE], w[MREC_CARR_WORD], w[MREC_CARR_STATE], car_hist_phase[slot],
                          car_hist_word[slot], car_hist_state[slot]));
  end else begin
    meas_fail($sformatf("record of sample %0d: no carrier history for it", t));
  end
  if (meas_coh_reset && (w[MREC_CARR_PHASE] != 0 || w[MREC_CARR_WORD] != 0 || w[MREC_CARR_STATE] != 0))
    meas_fail($sformatf("record of sample %0d: carrier words %08h %08h %08h with coherence at its reset words", t,
                        w[MREC_CARR_PHASE], w[MREC_CARR_WORD], w[MREC_CARR_STATE]));

  // periodic records one period apart
  if (meas_have_prev && meas_period_expected != 0 && w[1][MREC_SRC_PERIODIC] &&
      meas_prev[1][MREC_SRC_PERIODIC]) begin
    longint unsigned t0 = {meas_prev[1][15:0], meas_prev[0]};
    if (t - t0 != meas_period_expected)
      meas_fail($sformatf("periodic records of samples %0d and %0d, %0d apart, period %0d", t0, t, t - t0,
                          meas_period_expected));
  end
  foreach (meas_prev[i]) meas_prev[i] = w[i];
  meas_have_prev = 1'b1;
endfunction

// take every measurement record up to the write pointer, check its header,
// bursts and payload, and hand the room back
task automatic meas_drain();
  logic [31:0] wptr;
  apb.read(ring_reg(RING_MEAS, REG_RING_WPTR), wptr);
  while (meas_rptr != wptr) begin
    logic [31:0] word0 = ring_word(RING_MEAS, meas_rptr);
    logic [31:0] w[MEAS_WORDS];
    int count;
    if (word0 !== 32'(gbm_rec_header(MEAS_RING_PAYLOAD, RING_MEAS, meas_ring_seq)))
      meas_fail($sformatf("measurement record at offset 0x%0h: header 0x%08h, expected length %0d sequence %0d",
                          meas_rptr, word0, MEAS_RING_PAYLOAD, meas_ring_seq & 255));
    if (ring_word(RING_MEAS, meas_rptr + 4) !== 32'h0)
      meas_fail($sformatf("measurement record at offset 0x%0h: status word 0x%08h", meas_rptr,
                          ring_word(RING_MEAS, meas_rptr + 4)));
    for (int i = 0; i < MEAS_WORDS; i++) begin
      w[i] = ring_word(RING_MEAS, meas_rptr + 8 + 4 * i);
      meas_words.push_back(w[i]);
    end
    count = gbm_bursts(int'(ring_base[RING_MEAS]), int'(ring_size[RING_MEAS]), int'(meas_rptr), MEAS_RECORD_BYTES);
    for (int b = 0; b < count; b++) begin
      int i = next_ring_burst(RING_MEAS);
      if (i < 0) meas_fail($sformatf("measurement record at offset 0x%0h: burst %0d not seen", meas_rptr, b));
      else if (mem.log_addr[i] !== 32'(gbm_burst_addr(b)) || mem.log_beats[i] != gbm_burst_beats(b))
        meas_fail($sformatf("measurement record at offset 0x%0h: burst at 0x%08h of %0d beats, expected 0x%08h of %0d",
                            meas_rptr, mem.log_addr[i], mem.log_beats[i], gbm_burst_addr(b), gbm_burst_beats(b)));
    end
    check_meas_payload(w);
    meas_ring_seq++;
    meas_rptr = (meas_rptr + MEAS_RECORD_BYTES) % ring_size[RING_MEAS];
  end
  apb.write(ring_reg(RING_MEAS, REG_RING_RPTR), meas_rptr);
endtask

// poll the ring for a number of cycles
task automatic meas_run(longint unsigned cycles, int unsigned poll = 20000);
  longint unsigned start = cycle;
  while (cycle - start < cycles) begin
    repeat (poll) @(posedge clk);
    meas_drain();
  end
endtask

// wait for a channel state while the ring is drained
task automatic meas_wait_state(int ch, int wanted, longint unsigned limit, output bit reached);
  longint unsigned start = cycle;
  logic [31:0] status;
  reached = 1'b0;
  do begin
    meas_run(20000);
    apb.read(ch_reg(ch, REG_CH_STATUS), status);
    if (status[13:0] !== last_status[ch][13:0]) begin
      $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, ch, status[13:0], status[2:0]);
      last_status[ch] = status;
    end
    reached = int'(status[2:0]) == wanted;
  end while (!reached && cycle - start < limit);
endtask

// the unit's own probe and the figures of the run
function automatic void meas_report();
  $display("measurement records: %0d checked, %0d in TRACK, %0d phase pairs, %0d carrier pairs, %0d errors",
           meas_records_checked, meas_records_tracking, meas_code_pairs, meas_carrier_pairs, meas_record_errors);
  $display("largest code phase error %0.4f chip, largest Doppler phase advance error %0.4f cycle, %0d half-cycle slips",
           meas_worst_code, meas_worst_carrier, meas_slips);
  for (int p = 0; p < meas_probes; p++) begin
    $display("latch probe %0d: %0d cycles, %0d records, %0d drops, %0d mismatches with the model", p, meas_checked[p],
             meas_records[p], meas_drops[p], meas_errors[p]);
    if (meas_errors[p] != 0) fail($sformatf("latch probe %0d: %0d mismatches with the model", p, meas_errors[p]));
  end
  if (meas_probes == 0) fail("no measurement latch in the design");
endfunction
