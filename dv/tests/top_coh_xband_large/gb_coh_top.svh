// Coherent return-link carrier checks of the top-level tests, included after gb_top_env.svh

import "DPI-C" function void gb_stim_random_symbols(chandle handle, int count, int seed);

localparam real COH_FS_HZ = 81.92e6;
localparam real COH_TWO32 = 4294967296.0;
localparam int ST_TRACK = 5;

// Receive carrier phase jitter at 0 dB chip SNR with the reset loop gains,
// the settling swing left after the loop's start, and the table and
// amplitude rounding left in a block mean, in cycles (return-link
// specification, "Coherence accuracy"). The check starts once the followed
// channel has been in TRACK for COH_SETTLE cycles.
localparam real COH_JITTER_CYC = 0.000495;
localparam real COH_SWING_CYC = 0.0001;
localparam real COH_TABLE_CYC = 0.0001;
localparam longint COH_SETTLE = 1250000;
localparam int COH_BLOCK = 1024;

// one DAC step may be off by a table step and the amplitude rounding
localparam real COH_STEP_TOL = 0.002;
localparam real COH_HOLD_TOL = 0.0015;

// the latest effect cycle after a COMMIT access, and the two cycles from
// phase to pins
localparam int COH_EFFECT_MAX = 108;
localparam int COH_PIPE = 3;

typedef struct {
  bit en;
  bit sign;
  int ch;
  int m;
  int n;
  longint c;
  int k;
} coh_words_t;

// Frequency plan words for an uplink and a transmit LO in kHz, kappa +1
function automatic coh_words_t coh_plan(int ch, int m, int n, longint up_khz, longint lo_khz);
  coh_words_t w;
  longint x;
  x = ((longint'(m) * up_khz - longint'(n) * lo_khz) * 64'sd4294967296 + 64'sd40960) / 64'sd81920;
  w.en = 1'b1;
  w.sign = 1'b1;
  w.ch = ch;
  w.m = m;
  w.n = n;
  w.c = x / n;
  w.k = int'(x % n);
  return w;
endfunction

function automatic real coh_ratio(coh_words_t w);
  return w.n == 0 ? 0.0 : real'(w.m) / real'(w.n);
endfunction

function automatic real coh_sigma(coh_words_t w);
  return w.sign ? -1.0 : 1.0;
endfunction

function automatic real coh_bound(coh_words_t w);
  return coh_ratio(w) * (6.0 * $sqrt(2.0) * COH_JITTER_CYC + 2.0 * COH_SWING_CYC) + COH_TABLE_CYC;
endfunction

function automatic real fold_half(real x);
  return x - 0.5 * $floor(x / 0.5 + 0.5);
endfunction

function automatic real fold_one(real x);
  return x - $floor(x + 0.5);
endfunction

// cycle in which each channel was last seen to enter TRACK with carrier lock
longint coh_track_at[2] = '{0, 0};

// first cycle of the check for a carrier that follows channel ch
function automatic longint coh_settled(int ch, longint from_cycle);
  longint settled = coh_track_at[ch] + COH_SETTLE;
  return settled > from_cycle ? settled : from_cycle;
endfunction

// uplink sources with the carrier Doppler phase they were built with
real up_doppler[2];
real up_rate[2];
real up_phase0[2];
bit up_signal[2];
longint up_count[2];
longint up_first[2];

always @(posedge clk)
  for (int c = 0; c < 2; c++) if (source_on[c]) up_count[c] <= up_count[c] + 1;

// Doppler part of the generator's carrier phase of sample n, in cycles, not reduced
function automatic real up_phase(int c, longint n);
  real t = real'(n) / COH_FS_HZ;
  return up_phase0[c] + up_doppler[c] * t + 0.5 * up_rate[c] * t * t;
endfunction

// Sources change between clock edges, so the sample count and the model's
// own count stay together.
task automatic coh_source(int c, int seed, real chip_snr_db, real doppler_hz, real rate_hz_s, real phase0,
                          real code_phase);
  chandle h;
  h = gb_stim_new(seed, chip_snr_db, doppler_hz, rate_hz_s, phase0, code_phase, 12, 3, REG_CH_CODE_TAPS_RST,
                  REG_CH_CODE_INIT_RST);
  gb_stim_random_symbols(h, 4096, seed + 17);
  @(negedge clk);
  source[c] = h;
  up_count[c] = 0;
  up_first[c] = longint'(cycle) + 1;
  up_doppler[c] = doppler_hz;
  up_rate[c] = rate_hz_s;
  up_phase0[c] = phase0;
  up_signal[c] = 1'b1;
  source_on[c] = 1'b1;
endtask

task automatic coh_noise(int c, int seed);
  chandle h;
  h = gb_stim_new(seed, 0.0, 0.0, 0.0, 0.0, 0.0, 12, 0, REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
  gb_stim_signal_off(h, 1);
  @(negedge clk);
  source[c] = h;
  up_count[c] = 0;
  up_signal[c] = 1'b0;
  source_on[c] = 1'b1;
endtask

// Doppler phase of the sample on each ADC pin, over the last eight cycles
real up_hist[2][8];
bit up_hist_ok[2][8];

// design cycle 0 in testbench cycles, from the second edge after rst_n rises
longint design_origin = 0;
always @(posedge rst_n) design_origin = longint'(cycle) + 2;

// DAC table of the specification
function automatic int coh_mag(int k, int amp);
  int t;
  if (k == 0) return 0;
  if (k == 256) return amp;
  t = $rtoi(512.0 * $sin(2.0 * 3.14159265358979 * real'(k) / 1024.0) + 0.5);
  if (t > 511) t = 511;
  return (amp * t + 256) >>> 9;
endfunction

function automatic void coh_table(logic [31:0] phase, int amp, output int cos_v, output int sin_v);
  int a;
  a = int'(phase[29:22]);
  case (phase[31:30])
    2'd0: begin
      sin_v = coh_mag(a, amp);
      cos_v = coh_mag(256 - a, amp);
    end
    2'd1: begin
      sin_v = coh_mag(256 - a, amp);
      cos_v = -coh_mag(a, amp);
    end
    2'd2: begin
      sin_v = -coh_mag(a, amp);
      cos_v = -coh_mag(256 - a, amp);
    end
    default: begin
      sin_v = -coh_mag(256 - a, amp);
      cos_v = coh_mag(a, amp);
    end
  endcase
endfunction

// check modes of the DAC stream
typedef enum {
  COH_IDLE,
  COH_ZERO,
  COH_EXACT,
  COH_FOLLOW,
  COH_HOLD
} coh_mode_t;

coh_mode_t coh_mode = COH_IDLE;
coh_words_t coh_act;
int coh_amp = 1024;
string coh_phase_name = "";

// carrier ramp N*C + K per cycle, modulo N*2^32
longint unsigned coh_acc = 0;

// last DAC sample
real dac_angle_prev;
bit dac_prev_ok = 1'b0;
longint dac_zero_samples = 0;
longint dac_on_samples = 0;

// COH_ZERO and COH_EXACT: the exact phase of the specification
longint exact_origin = -1;
longint exact_checked = 0;
longint exact_bad = 0;
longint exact_first_bad = -1;
longint exact_commit = 0;
longint exact_first_step = -1;
bit exact_strict = 1'b1;

// COH_FOLLOW: error against the uplink, a reference and block means
longint follow_arm = 0;
bit follow_ref_ok = 1'b0;
real follow_e0;
real follow_ref;
real follow_sum;
int follow_count;
real follow_worst_block = 0.0;
real follow_worst_sample = 0.0;
real follow_sq_sum = 0.0;
longint follow_blocks = 0;
longint follow_bad = 0;
longint follow_samples = 0;
real follow_run_worst = 0.0;
longint follow_run_blocks = 0;
real follow_run_sample = 0.0;
longint follow_run_sample_at = 0;
bit coh_trace = $test$plusargs("coh_trace");

// transition at a commit: every step is the old or the new one
bit trans_on = 1'b0;
coh_words_t trans_old;
coh_words_t trans_new;
bit trans_old_fixed = 1'b0;
real trans_old_step;
longint trans_start = 0;
longint trans_effect = -1;
longint trans_jumps = 0;
longint trans_late = 0;
coh_mode_t trans_next_mode;

// The word a carrier starts to follow is repaid in one step by the first
// job, so a start from a held or zero word may show one step of any size.
bit trans_repay_ok = 1'b0;
longint trans_repay = -1;

// COH_HOLD: unwrapped DAC phase for a straight-line fit
real hold_u;
longint hold_cycle[$];
real hold_phase[$];
real hold_step[$];
longint hold_gaps = 0;

// expected phase step of one DAC sample under a set of words, in cycles
function automatic real coh_step(coh_words_t w, longint s);
  real step;
  int slot0 = int'((s - COH_PIPE) & 7);
  int slot1 = int'((s - COH_PIPE - 1) & 7);
  step = (real'(w.c) + (w.n == 0 ? 0.0 : real'(w.k) / real'(w.n))) / COH_TWO32;
  if (w.en && w.n != 0 && up_hist_ok[w.ch][slot0] && up_hist_ok[w.ch][slot1])
    step -= coh_sigma(w) * coh_ratio(w) * (up_hist[w.ch][slot0] - up_hist[w.ch][slot1]);
  return fold_half(step);
endfunction

// phase that the DAC sample of cycle s should carry, less a constant
function automatic real coh_expected(coh_words_t w, longint s);
  real e;
  int slot = int'((s - COH_PIPE) & 7);
  e = w.n == 0 ? real'(coh_acc) / COH_TWO32 : real'(coh_acc) / (real'(w.n) * COH_TWO32);
  if (w.en && w.n != 0) e -= coh_sigma(w) * coh_ratio(w) * up_hist[w.ch][slot];
  return e;
endfunction

function automatic void coh_acc_step(coh_words_t w);
  longint unsigned modulus;
  if (w.n == 0) begin
    coh_acc = (coh_acc + longint'(w.c)) & 64'hFFFF_FFFF;
  end else begin
    modulus = longint'(w.n) << 32;
    coh_acc = (coh_acc + longint'(w.n) * longint'(w.c) + longint'(w.k)) % modulus;
  end
endfunction

function automatic void coh_exact_sample(longint s, int di, int dq);
  int cos_v;
  int sin_v;
  longint k;
  logic [31:0] phase;
  bit ok;
  if (coh_mode == COH_ZERO || exact_origin < 0) begin
    phase = 32'h0;
  end else begin
    k = s - 2 - exact_origin;
    phase = 32'(longint'(coh_act.c) * k + (coh_act.n == 0 ? 0 : (longint'(coh_act.k) * k) / coh_act.n));
  end
  coh_table(phase, coh_amp, cos_v, sin_v);
  ok = (di == cos_v && dq == sin_v) || (di == -cos_v && dq == -sin_v);
  if (coh_mode == COH_EXACT && exact_origin < 0 && !ok) begin
    // The first step of the new ramp sets the origin: P is C in cycle origin + 1.
    coh_table(32'(coh_act.c), coh_amp, cos_v, sin_v);
    if ((di == cos_v && dq == sin_v) || (di == -cos_v && dq == -sin_v)) begin
      exact_origin = s - COH_PIPE;
      exact_first_step = s;
      if (s - exact_commit > COH_EFFECT_MAX + COH_PIPE + 1)
        fail($sformatf("%s: the new carrier words show at cycle %0d, %0d cycles after the commit, %0d allowed",
                       coh_phase_name, s, s - exact_commit, COH_EFFECT_MAX + COH_PIPE + 1));
      ok = 1'b1;
    end
  end
  exact_checked++;
  if (!ok) begin
    exact_bad++;
    if (exact_first_bad < 0) exact_first_bad = s;
    if (exact_strict && exact_bad <= 5)
      fail($sformatf("%s: DAC %0d/%0d in cycle %0d, expected +-%0d/%0d from phase 0x%08h", coh_phase_name, di, dq,
                     s, cos_v, sin_v, phase));
  end
endfunction

function automatic void coh_follow_sample(longint s, real angle);
  real e;
  real d;
  real mean;
  if (s < follow_arm) return;
  e = angle - coh_expected(coh_act, s);
  if (!follow_ref_ok) begin
    if (follow_count == 0) follow_e0 = e;
    follow_sum += fold_half(e - follow_e0);
    follow_count++;
    if (follow_count == COH_BLOCK) begin
      follow_ref = follow_e0 + follow_sum / COH_BLOCK;
      follow_ref_ok = 1'b1;
      follow_sum = 0.0;
      follow_count = 0;
      $display("cycle %0d: %s: reference taken, %0.5f cycle", s, coh_phase_name, fold_half(follow_ref));
    end
    return;
  end
  d = fold_half(e - follow_ref);
  follow_samples++;
  if ((d < 0 ? -d : d) > follow_worst_sample) follow_worst_sample = d < 0 ? -d : d;
  if ((d < 0 ? -d : d) > follow_run_sample) begin
    follow_run_sample = d < 0 ? -d : d;
    follow_run_sample_at = s;
  end
  follow_sum += d;
  follow_count++;
  if (follow_count == COH_BLOCK) begin
    mean = follow_sum / COH_BLOCK;
    follow_blocks++;
    follow_run_blocks++;
    follow_sq_sum += mean * mean;
    if ((mean < 0 ? -mean : mean) > follow_worst_block) follow_worst_block = mean < 0 ? -mean : mean;
    if ((mean < 0 ? -mean : mean) > follow_run_worst) follow_run_worst = mean < 0 ? -mean : mean;
    if (coh_trace) $display("block %0d %0.6f", s, mean);
    if ((mean < 0 ? -mean : mean) > coh_bound(coh_act)) begin
      follow_bad++;
      if (follow_bad <= 5)
        fail($sformatf("%s: carrier phase error %0.5f cycle in the block ending at cycle %0d, bound %0.5f",
                       coh_phase_name, mean, s, coh_bound(coh_act)));
    end
    follow_sum = 0.0;
    follow_count = 0;
  end
endfunction

function automatic void coh_follow_restart(longint arm);
  follow_arm = arm;
  follow_ref_ok = 1'b0;
  follow_sum = 0.0;
  follow_count = 0;
  follow_run_worst = 0.0;
  follow_run_blocks = 0;
  follow_run_sample = 0.0;
endfunction

function automatic void coh_trans_sample(longint s, real step);
  real old_step;
  real new_step;
  real e_old;
  real e_new;
  bit is_old;
  bit is_new;
  old_step = trans_old_fixed ? trans_old_step : coh_step(trans_old, s);
  new_step = coh_step(trans_new, s);
  e_old = fold_half(step - old_step);
  e_new = fold_half(step - new_step);
  is_old = (e_old < 0 ? -e_old : e_old) <= COH_STEP_TOL;
  is_new = (e_new < 0 ? -e_new : e_new) <= COH_STEP_TOL;
  if (!is_old && !is_new && trans_repay_ok && trans_effect >= 0 && trans_repay < 0 &&
      s <= trans_effect + COH_EFFECT_MAX + 2) begin
    trans_repay = s;
  end else if (!is_old && !is_new) begin
    trans_jumps++;
    if (trans_jumps <= 5)
      fail($sformatf("%s: DAC phase step %0.5f cycle in cycle %0d is neither the old %0.5f nor the new %0.5f",
                     coh_phase_name, step, s, old_step, new_step));
  end else if (trans_effect < 0 && is_new && !is_old) begin
    trans_effect = s;
  end else if (trans_effect >= 0 && is_old && !is_new) begin
    trans_late++;
    if (trans_late <= 5)
      fail($sformatf("%s: old DAC phase step in cycle %0d, after the new one from cycle %0d", coh_phase_name, s,
                     trans_effect));
  end
endfunction

always @(negedge clk) begin
  longint s;
  int di;
  int dq;
  real angle;
  real step;
  bit on;
  s = longint'(cycle);
  for (int c = 0; c < 2; c++) begin
    up_hist_ok[c][s&7] = source_on[c] && up_signal[c] && up_count[c] > 0;
    up_hist[c][s&7] = up_hist_ok[c][s&7] ? up_phase(c, up_count[c] - 1) : 0.0;
  end
  di = int'($signed(dac_i));
  dq = int'($signed(dac_q));
  on = rst_n === 1'b1 && (di != 0 || dq != 0);
  if (rst_n === 1'b1 && !on) dac_zero_samples++;
  if (on) dac_on_samples++;
  angle = on ? $atan2(real'(dq), real'(di)) / (2.0 * 3.14159265358979) : 0.0;
  step = on && dac_prev_ok ? fold_half(angle - dac_angle_prev) : 0.0;

  if (on && dac_prev_ok && trans_on && s > trans_start) coh_trans_sample(s, step);
  if (trans_on && trans_effect >= 0 && s == trans_effect + 1) begin
    coh_act = trans_new;
    // A follow start is the channel's entry to TRACK with lock, and the
    // reference waits until the receive loop's swing from there has died down.
    if (trans_next_mode == COH_FOLLOW) begin
      coh_mode = COH_FOLLOW;
      if (trans_repay_ok) coh_track_at[trans_new.ch] = s;
      coh_follow_restart(coh_settled(trans_new.ch, s + 256));
    end
  end
  if (on) begin
    case (coh_mode)
      COH_ZERO, COH_EXACT: if (!trans_on || trans_effect < 0 || s < trans_effect) coh_exact_sample(s, di, dq);
      COH_FOLLOW: if (!trans_on || (trans_effect >= 0 && s > trans_effect)) coh_follow_sample(s, angle);
      COH_HOLD: begin
        if (!dac_prev_ok) hold_gaps++;
        hold_u += step;
        hold_cycle.push_back(s);
        hold_phase.push_back(hold_u);
        hold_step.push_back(step);
      end
      default: ;
    endcase
  end
  coh_acc_step(coh_act);
  dac_prev_ok = on;
  dac_angle_prev = angle;
end

// register words of a set
task automatic coh_write(coh_words_t w);
  apb.write(REG_TX_COH_CTRL, 32'(w.en) | (32'(w.sign) << 1) | (32'(w.ch & 1) << 2));
  apb.write(REG_TX_COH_RATIO, 32'(w.m & 12'hFFF) | (32'(w.n & 12'hFFF) << 16));
  apb.write(REG_TX_COH_CWORD, 32'(w.c));
  apb.write(REG_TX_COH_CNUM, 32'(w.k & 12'hFFF));
endtask

// The COMMIT write, then the pending bit, which must clear by the effect cycle
task automatic coh_commit(logic [31:0] tx_ctrl, output longint access);
  logic [31:0] status;
  apb.write(REG_TX_CTRL, tx_ctrl | (32'h1 << TX_CTRL_COMMIT));
  access = longint'(cycle);
  repeat (COH_EFFECT_MAX + 4) @(posedge clk);
  apb.read(REG_TX_STATUS, status);
  if (status[TX_STATUS_COH_PENDING])
    fail($sformatf("%s: TX_STATUS 0x%08h still pending %0d cycles after the commit", coh_phase_name, status,
                   COH_EFFECT_MAX + 4));
endtask

// A commit seen as a change of the DAC step, then the next check
task automatic coh_switch(coh_words_t next, logic [31:0] tx_ctrl, coh_mode_t mode_after, string name);
  longint access;
  trans_old = coh_act;
  trans_new = next;
  trans_old_fixed = 1'b0;
  trans_effect = -1;
  trans_repay_ok = 1'b0;
  trans_repay = -1;
  trans_next_mode = mode_after;
  trans_start = longint'(cycle);
  trans_on = 1'b1;
  coh_write(next);
  coh_commit(tx_ctrl, access);
  repeat (200) @(posedge clk);
  trans_on = 1'b0;
  if (trans_effect < 0) begin
    fail($sformatf("%s: no change of the DAC phase step within %0d cycles of the commit", name, 300));
  end else begin
    $display("cycle %0d: %s takes effect, the first new step is %0d cycles after the COMMIT access", trans_effect,
             name, trans_effect - access);
    if (trans_effect - access > COH_EFFECT_MAX + COH_PIPE + 1)
      fail($sformatf("%s: first new DAC step %0d cycles after the COMMIT access, %0d allowed", name,
                     trans_effect - access, COH_EFFECT_MAX + COH_PIPE + 1));
  end
  coh_phase_name = name;
endtask

// TX_STATUS carrier bits against what the test expects
task automatic coh_status(bit follow, bit hold, string what);
  logic [31:0] status;
  apb.read(REG_TX_STATUS, status);
  if (status[TX_STATUS_COH_FOLLOW] !== follow || status[TX_STATUS_COH_HOLD] !== hold ||
      status[TX_STATUS_COH_N_ZERO] !== 1'b0 || status[TX_STATUS_COH_PENDING] !== 1'b0)
    fail($sformatf("%s: TX_STATUS 0x%08h, COH_FOLLOW %0d and COH_HOLD %0d expected", what, status, follow, hold));
endtask

// Doppler word that software predicts for an RF Doppler
function automatic logic [31:0] coh_doppler_word(real doppler_hz);
  return 32'($rtoi(-doppler_hz * COH_TWO32 / COH_FS_HZ));
endfunction

// Tracking set-up at SF 12: one in-bound update for frequency lock and the
// reset loop gains, acquisition around the predicted Doppler
task automatic coh_channel(int ch, real doppler_hz);
  apb.write(ch_reg(ch, REG_CH_SF), sf_word(12));
  apb.write(ch_reg(ch, REG_CH_FLL), (REG_CH_FLL_RST & 32'h00FF_0FFF) | (32'd1 << FLL_LOCK_COUNT_LSB) |
            (32'd40 << FLL_UPDATE_LIMIT_LSB));
  apb.write(ch_reg(ch, REG_CH_LOOP0), LOOP0_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_LOOP1), LOOP1_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_LOOP2), LOOP2_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_DOP_CENTRE), coh_doppler_word(doppler_hz));
endtask

// phase-0 and exact ramps
function automatic void coh_exact_start(coh_mode_t mode, coh_words_t w, longint commit_cycle, string name);
  coh_mode = mode;
  coh_act = w;
  exact_origin = -1;
  exact_commit = commit_cycle;
  exact_first_step = -1;
  exact_first_bad = -1;
  exact_strict = 1'b1;
  coh_phase_name = name;
endfunction

function automatic void coh_exact_report(int min_samples);
  $display("%s: %0d DAC samples against the exact phase, %0d differ, first ramp step at cycle %0d", coh_phase_name,
           exact_checked, exact_bad, exact_first_step);
  if (exact_checked < min_samples)
    fail($sformatf("%s: %0d DAC samples checked, %0d wanted", coh_phase_name, exact_checked, min_samples));
  exact_checked = 0;
  exact_bad = 0;
endfunction

function automatic void coh_follow_report(string what, longint min_blocks);
  $display("%s: %0d blocks of %0d samples, largest block error %0.5f cycle (bound %0.5f), largest sample %0.5f in cycle %0d",
           what, follow_run_blocks, COH_BLOCK, follow_run_worst, coh_bound(coh_act), follow_run_sample,
           follow_run_sample_at);
  if (follow_run_blocks < min_blocks)
    fail($sformatf("%s: %0d blocks checked against the uplink, %0d wanted", what, follow_run_blocks, min_blocks));
endfunction

// Hold: the DAC phase lies on one straight line over the window
function automatic void coh_hold_check(longint from_cycle, longint to_cycle, output real slope, input string what);
  real sx = 0.0, sy = 0.0, sxx = 0.0, sxy = 0.0, n = 0.0;
  real x0;
  real intercept;
  real worst = 0.0;
  slope = 0.0;
  foreach (hold_cycle[i]) begin
    real x;
    if (hold_cycle[i] < from_cycle || hold_cycle[i] > to_cycle) continue;
    if (n == 0.0) x0 = real'(hold_cycle[i]);
    x = real'(hold_cycle[i]) - x0;
    sx += x;
    sy += hold_phase[i];
    sxx += x * x;
    sxy += x * hold_phase[i];
    n += 1.0;
  end
  if (n < 10000.0) begin
    fail($sformatf("%s: only %0d DAC samples while holding", what, $rtoi(n)));
    return;
  end
  slope = (n * sxy - sx * sy) / (n * sxx - sx * sx);
  intercept = (sy - slope * sx) / n;
  foreach (hold_cycle[i]) begin
    real r;
    if (hold_cycle[i] < from_cycle || hold_cycle[i] > to_cycle) continue;
    r = hold_phase[i] - intercept - slope * (real'(hold_cycle[i]) - x0);
    if (r < 0) r = -r;
    if (r > worst) worst = r;
  end
  $display("%s: %0d samples, DAC frequency %0.3f Hz, largest distance from one straight phase %0.5f cycle", what,
           $rtoi(n), slope * COH_FS_HZ, worst);
  if (worst > COH_HOLD_TOL)
    fail($sformatf("%s: DAC phase leaves a constant frequency by %0.5f cycle, %0.5f allowed", what, worst,
                   COH_HOLD_TOL));
  if (hold_gaps != 0) fail($sformatf("%s: %0d gaps in the DAC stream while holding", what, hold_gaps));
endfunction

// measurement records of ring 2
localparam int COH_REC_WORDS = 19;
typedef struct {
  longint t;
  logic [31:0] w[COH_REC_WORDS];
} coh_rec_t;

coh_rec_t coh_recs[$];
int coh_rec_seq = 0;
int coh_rec_short = 0;
logic [31:0] coh_ring_base = 32'h3000_0000;
logic [31:0] coh_ring_size = 32'h0000_2000;
logic [31:0] coh_ring_rptr = 0;
bit coh_ring_on = 1'b0;

task automatic coh_ring_setup();
  apb.write(ring_reg(RING_MEAS, REG_RING_BASE), coh_ring_base);
  apb.write(ring_reg(RING_MEAS, REG_RING_SIZE), coh_ring_size);
  apb.write(ring_reg(RING_MEAS, REG_RING_RPTR), 32'h0);
  coh_ring_rptr = 0;
  coh_rec_seq = 0;
  coh_ring_on = 1'b1;
  mem.fill(coh_ring_base, int'(coh_ring_size), 8'hEE);
endtask

function automatic logic [31:0] coh_ring_word(logic [31:0] offset);
  logic [31:0] word;
  for (int b = 0; b < 4; b++) word[8*b+:8] = mem.peek(coh_ring_base + ((offset + 32'(b)) % coh_ring_size));
  return word;
endfunction

task automatic coh_ring_drain();
  logic [31:0] wptr;
  apb.read(ring_reg(RING_MEAS, REG_RING_WPTR), wptr);
  while (coh_ring_rptr != wptr) begin
    logic [31:0] head;
    int len;
    coh_rec_t rec;
    head = coh_ring_word(coh_ring_rptr);
    len = int'(head[15:0]);
    if (head[17:16] !== 2'd2 || head[31:24] !== 8'(coh_rec_seq))
      fail($sformatf("measurement record header 0x%08h, ring 2 and sequence %0d expected", head, coh_rec_seq & 255));
    if (len != 4 * COH_REC_WORDS) begin
      coh_rec_short++;
      if (coh_rec_short <= 3)
        fail($sformatf("measurement record of %0d payload bytes, %0d expected", len, 4 * COH_REC_WORDS));
    end else begin
      for (int i = 0; i < COH_REC_WORDS; i++) rec.w[i] = coh_ring_word(coh_ring_rptr + 8 + 32'(4 * i));
      rec.t = longint'({rec.w[MREC_TIME_HI][15:0], rec.w[MREC_TIME_LO]});
      coh_recs.push_back(rec);
    end
    coh_rec_seq++;
    if (len < 8 || len > 1024) begin
      coh_ring_rptr = wptr;
      break;
    end
    coh_ring_rptr = (coh_ring_rptr + 32'(8 + ((len + 3) / 4) * 4)) % coh_ring_size;
  end
  apb.write(ring_reg(RING_MEAS, REG_RING_RPTR), coh_ring_rptr);
endtask

// Windows in testbench cycles in which the carrier follows one channel
// under one set of words in every cycle
typedef struct {
  longint from_cycle;
  longint to_cycle;
  coh_words_t w;
  string name;
  real doppler;
  real rate;
  real phase0;
  longint first;
} coh_window_t;

coh_window_t coh_windows[$];

function automatic void coh_window(longint from_cycle, longint to_cycle, coh_words_t w, string name);
  coh_window_t win;
  win.from_cycle = from_cycle;
  win.to_cycle = to_cycle;
  win.w = w;
  win.name = name;
  win.doppler = up_doppler[w.ch];
  win.rate = up_rate[w.ch];
  win.phase0 = up_phase0[w.ch];
  win.first = up_first[w.ch];
  coh_windows.push_back(win);
endfunction

function automatic logic signed [127:0] coh_mod(logic signed [127:0] x, logic signed [127:0] m);
  logic signed [127:0] r;
  r = x % m;
  if (r < 0) r += m;
  return r;
endfunction

// The ratio relation between two records of one window, exactly
function automatic bit coh_pair(coh_rec_t r1, coh_rec_t r2, coh_words_t w, bit signed_words);
  logic signed [127:0] modulus;
  logic signed [127:0] lhs;
  logic signed [127:0] rhs;
  logic signed [127:0] phi1;
  logic signed [127:0] phi2;
  logic signed [127:0] d1;
  logic signed [127:0] d2;
  int base = MREC_CH0 + MREC_CH_WORDS * w.ch;
  modulus = 128'(w.n) << 32;
  phi1 = $signed({r1.w[base+MREC_CH_DPH_CYCLES], r1.w[base+MREC_CH_DPH_FRAC]});
  phi2 = $signed({r2.w[base+MREC_CH_DPH_CYCLES], r2.w[base+MREC_CH_DPH_FRAC]});
  d1 = signed_words ? 128'($signed(r1.w[MREC_CARR_WORD])) : 128'(r1.w[MREC_CARR_WORD]);
  d2 = signed_words ? 128'($signed(r2.w[MREC_CARR_WORD])) : 128'(r2.w[MREC_CARR_WORD]);
  lhs = 128'(w.n) * 128'(r2.w[MREC_CARR_PHASE]) - 128'(w.n) * 128'(r1.w[MREC_CARR_PHASE]) +
        128'(r2.w[MREC_CARR_STATE][11:0]) - 128'(r1.w[MREC_CARR_STATE][11:0]);
  rhs = (w.sign ? -128'sd1 : 128'sd1) * 128'(w.m) * (phi2 - phi1 - d2 + d1) +
        (128'(w.n) * 128'(w.c) + 128'(w.k)) * 128'(r2.t - r1.t);
  return coh_mod(lhs - rhs, modulus) == 0;
endfunction

// Receive loop's own phase error in the records of a window, largest
// distance from its first value, for the log
function automatic real coh_rx_wander(int k);
  real first;
  real worst = 0.0;
  bit have = 1'b0;
  int ch = coh_windows[k].w.ch;
  int base = MREC_CH0 + MREC_CH_WORDS * ch;
  foreach (coh_recs[i]) begin
    longint tb_cycle = coh_recs[i].t + design_origin;
    real phi;
    real err;
    real t;
    if (tb_cycle < coh_windows[k].from_cycle || tb_cycle > coh_windows[k].to_cycle) continue;
    phi = real'($signed({coh_recs[i].w[base+MREC_CH_DPH_CYCLES], coh_recs[i].w[base+MREC_CH_DPH_FRAC]})) / COH_TWO32;
    t = real'(tb_cycle - coh_windows[k].first) / COH_FS_HZ;
    err = fold_half(phi + coh_windows[k].phase0 + coh_windows[k].doppler * t + 0.5 * coh_windows[k].rate * t * t);
    if (!have) first = err;
    have = 1'b1;
    if (coh_trace) $display("record %0d receive error %0.6f", tb_cycle, fold_half(err - first));
    if ((fold_half(err - first) < 0 ? -fold_half(err - first) : fold_half(err - first)) > worst)
      worst = fold_half(err - first) < 0 ? -fold_half(err - first) : fold_half(err - first);
  end
  return worst;
endfunction

function automatic void coh_check_records(int min_pairs);
  int pairs = 0;
  int bad = 0;
  int field_bad = 0;
  foreach (coh_windows[k]) begin
    coh_rec_t prev;
    bit have = 1'b0;
    int in_window = 0;
    foreach (coh_recs[i]) begin
      coh_rec_t r = coh_recs[i];
      longint tb_cycle = r.t + design_origin;
      logic [31:0] state = r.w[MREC_CARR_STATE];
      if (tb_cycle < coh_windows[k].from_cycle || tb_cycle > coh_windows[k].to_cycle) continue;
      in_window++;
      if (!state[MREC_CARR_FOLLOW] || !state[MREC_CARR_COH_EN] || (NCH > 1 && state[MREC_CARR_CH] !== 1'(coh_windows[k].w.ch)) ||
          (NCH == 1 && state[MREC_CARR_CH] !== 1'b0) || int'(state[11:0]) >= coh_windows[k].w.n) begin
        field_bad++;
        if (field_bad <= 5)
          fail($sformatf("%s: record at sample %0d has word 18 0x%08h inside a following window",
                         coh_windows[k].name, r.t, state));
        have = 1'b0;
        continue;
      end
      if (state[MREC_CARR_PENDING]) begin
        have = 1'b0;
        continue;
      end
      if (have) begin
        pairs++;
        if (!coh_pair(prev, r, coh_windows[k].w, 1'b1)) begin
          bad++;
          if (bad <= 5)
            fail($sformatf("%s: records at samples %0d and %0d break the ratio relation (%s with unsigned words)",
                           coh_windows[k].name, prev.t, r.t,
                           coh_pair(prev, r, coh_windows[k].w, 1'b0) ? "it holds" : "nor"));
        end
      end
      prev = r;
      have = 1'b1;
    end
    $display("%s: %0d records in the window, receive carrier phase error wanders by %0.5f cycle (%0.5f at the DAC)",
             coh_windows[k].name, in_window, coh_rx_wander(k), coh_rx_wander(k) * coh_ratio(coh_windows[k].w));
  end
  $display("ratio relation: %0d record pairs checked, %0d break it", pairs, bad);
  if (pairs < min_pairs) fail($sformatf("%0d record pairs checked, %0d wanted", pairs, min_pairs));
endfunction

// MEAS_SNAP16 to MEAS_SNAP18 against the record of the same sequence number
int coh_snap_checked = 0;
task automatic coh_snap_check();
  logic [31:0] seq0;
  logic [31:0] seq1;
  logic [31:0] snap[3];
  apb.read(REG_MEAS_SEQ, seq0);
  for (int j = 0; j < 3; j++) apb.read(REG_MEAS_SNAP16 + 12'(4 * j), snap[j]);
  apb.read(REG_MEAS_SEQ, seq1);
  if (seq0 !== seq1) return;
  repeat (3000) @(posedge clk);
  coh_ring_drain();
  foreach (coh_recs[i]) begin
    if (coh_recs[i].w[MREC_SEQ][15:0] !== seq0[15:0]) continue;
    coh_snap_checked++;
    for (int j = 0; j < 3; j++)
      if (snap[j] !== coh_recs[i].w[16+j])
        fail($sformatf("MEAS_SNAP%0d 0x%08h, the record of sequence %0d has 0x%08h", 16 + j, snap[j], seq0[15:0],
                       coh_recs[i].w[16+j]));
  end
endtask

// a run with the ring drained as it goes
task automatic coh_run(longint unsigned cycles);
  longint unsigned start = cycle;
  while (cycle - start < cycles) begin
    repeat (20000) @(posedge clk);
    if (coh_ring_on) coh_ring_drain();
    for (int c = 0; c < NCH; c++) begin
      logic [31:0] status;
      apb.read(ch_reg(c, REG_CH_STATUS), status);
      if (status[13:0] !== last_status[c][13:0]) begin
        $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, c, status[13:0], status[2:0]);
        last_status[c] = status;
      end
    end
  end
endtask

function automatic void coh_summary();
  $display("carrier phase: %0d blocks, largest block error %0.5f cycle, rms %0.6f cycle, largest sample %0.5f",
           follow_blocks, follow_worst_block, follow_blocks == 0 ? 0.0 : $sqrt(follow_sq_sum / follow_blocks),
           follow_worst_sample);
endfunction

// poll a channel until it is in a state, TRACK also with carrier lock
task automatic coh_wait_state(int ch, int wanted, longint unsigned limit_cycles, output bit reached,
                              output longint last_other);
  longint unsigned start = cycle;
  logic [31:0] status;
  reached = 1'b0;
  last_other = longint'(cycle);
  do begin
    apb.read(ch_reg(ch, REG_CH_STATUS), status);
    if (status[13:0] !== last_status[ch][13:0]) begin
      $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, ch, status[13:0], status[2:0]);
      last_status[ch] = status;
    end
    if (int'(status[2:0]) == wanted && (wanted != ST_TRACK || status[CH_STATUS_CARR_LOCK])) begin
      reached = 1'b1;
      if (wanted == ST_TRACK) coh_track_at[ch] = longint'(cycle);
      return;
    end
    last_other = longint'(cycle) - 3;
    repeat (2000) @(posedge clk);
    if (coh_ring_on) coh_ring_drain();
  end while (cycle - start < limit_cycles);
endtask
