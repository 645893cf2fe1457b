// Helpers of the top-level tracking and sequencer tests, included after gb_top_env.svh
import gb_trk_probe_pkg::*;

localparam int ST_IDLE = 0;
localparam int ST_FREQ_ACQ = 1;
localparam int ST_CODE_SEARCH = 2;
localparam int ST_PULL_IN = 4;
localparam int ST_TRACK = 5;
localparam int ST_HOLDOFF = 6;
localparam real HZ_PER_LSB = 81.92e6 / 4294967296.0;

always @(posedge clk) probe_cycle = longint'(cycle);

// data symbols pushed into a generator, from a seed of their own
function automatic chandle make_track_source(int seed, real chip_snr_db, real doppler_hz, real doppler_rate,
                                             real code_phase, int sf, int m0, int symbols, int symbol_seed,
                                             int init = REG_CH_CODE_INIT_RST);
  chandle h;
  h = gb_stim_new(seed, chip_snr_db, doppler_hz, doppler_rate, 0.25, code_phase, sf, m0, REG_CH_CODE_TAPS_RST,
                  init);
  for (int i = 0; i < symbols; i++) gb_stim_push_symbol(h, gb_trk_symbol(symbol_seed, i));
  return h;
endfunction

function automatic chandle make_noise_source(int seed);
  chandle h;
  h = gb_stim_new(seed, 0.0, 0.0, 0.0, 0.0, 0.0, 12, 0, REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
  gb_stim_signal_off(h, 1);
  return h;
endfunction

// Tracking set-up. Frequency locks after one in-bound update, the loop fields
// keep their reset values, and dumps come every dump_len chips as well as at
// boundaries.
task automatic track_config(int ch, int sf, int dump_len = 0, int update_limit = 40, int lock_count = 1,
                            logic [31:0] limits = REG_CH_LIMITS_RST, int sym_passes = -1);
  apb.write(ch_reg(ch, REG_CH_SF), sf_word(sf, sym_passes));
  apb.write(ch_reg(ch, REG_CH_FLL), (REG_CH_FLL_RST & 32'h00FF_0FFF) | (32'(lock_count & 15) << FLL_LOCK_COUNT_LSB) |
            (32'(update_limit & 255) << FLL_UPDATE_LIMIT_LSB));
  apb.write(ch_reg(ch, REG_CH_LOOP0), LOOP0_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_LOOP1), LOOP1_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_LOOP2), LOOP2_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_TRK), REG_CH_TRK_RST | (32'(dump_len) << TRK_DUMP_LEN_LSB));
  apb.write(ch_reg(ch, REG_CH_LIMITS), limits);
endtask

task automatic read_status(int ch, output logic [31:0] status);
  apb.read(ch_reg(ch, REG_CH_STATUS), status);
endtask

function automatic logic [23:0] irq_bit(int ch, int source);
  return 24'(1) << (ch * IRQ_CH_STRIDE + source);
endfunction

task automatic read_irq(output logic [31:0] status);
  apb.read(REG_IRQ_STATUS, status);
endtask

// poll the channel state until it equals the wanted one
task automatic wait_state(int ch, int wanted, longint unsigned limit_cycles, output bit reached,
                          input int unsigned poll = 2000);
  longint unsigned start = cycle;
  logic [31:0] status;
  reached = 1'b0;
  do begin
    read_status(ch, status);
    if (status[13:0] !== last_status[ch][13:0]) begin
      $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, ch, status[13:0], status[2:0]);
      last_status[ch] = status;
    end
    if (int'(status[2:0]) == wanted) begin
      reached = 1'b1;
      return;
    end
    repeat (poll) @(posedge clk);
  end while (cycle - start < limit_cycles);
endtask

// Doppler word against the generator's carrier Doppler
task automatic check_doppler(int ch, chandle stim, real bound_hz, output real error_hz);
  logic [31:0] word;
  real truth;
  apb.read(ch_reg(ch, REG_CH_DOPPLER), word);
  truth = gb_stim_true_doppler(stim);
  error_hz = -real'($signed(word)) * HZ_PER_LSB - truth;
  if (error_hz > bound_hz || error_hz < -bound_hz)
    fail($sformatf("channel %0d: Doppler word 0x%08h is %0.1f Hz from the stimulus (%0.1f Hz), bound %0.1f Hz",
                   ch, word, error_hz, truth, bound_hz));
endtask

// hard decisions of the logged soft symbols against the transmitted list,
// with each sent symbol seen rep times and either carrier polarity
function automatic void check_decisions(int probe, int first, int count, int symbol_seed, int symbols, int rep,
                                        int allowed);
  int best = count + 1;
  int best_offset = -1;
  int decision[];
  if (sym_soft_log[probe].size() < first + count) begin
    fail($sformatf("only %0d soft symbols logged, %0d needed", sym_soft_log[probe].size(), first + count));
    return;
  end
  decision = new[count];
  for (int i = 0; i < count; i++) decision[i] = sym_soft_log[probe][first+i] <= 3 ? 1 : -1;
  for (int offset = 0; offset < symbols * rep; offset++) begin
    int same = 0;
    int flipped = 0;
    for (int i = 0; i < count; i++) begin
      int sent = gb_trk_symbol(symbol_seed, ((offset + i) / rep) % symbols);
      if (decision[i] == sent) flipped++;
      else same++;
      if (same >= best && flipped >= best) break;
    end
    if (same < best) begin
      best = same;
      best_offset = offset;
    end
    if (flipped < best) begin
      best = flipped;
      best_offset = offset;
    end
  end
  $display("soft symbols %0d to %0d: %0d decision errors at the best alignment (offset %0d)", first,
           first + count - 1, best, best_offset);
  if (best > allowed)
    fail($sformatf("%0d of %0d hard decisions differ from the sent symbols, %0d allowed", best, count, allowed));
endfunction

// code phase register, logged only (its layout is not in the interface document)
task automatic log_code_phase(int ch);
  logic [31:0] data;
  apb.read(ch_reg(ch, REG_CH_CODE_PHASE), data);
  $display("cycle %0d: channel %0d CH_CODE_PHASE 0x%08h", cycle, ch, data);
endtask

// probe results that every tracking test checks at the end
function automatic void check_probes();
  for (int i = 0; i < code_probes; i++) begin
    if (nco_errors[i] != 0) fail($sformatf("code probe %0d: %0d NCO steps off the rate and slews", i, nco_errors[i]));
    if (nco_checked[i] == 0) fail($sformatf("code probe %0d checked no NCO step", i));
  end
  for (int i = 0; i < sym_probes; i++)
    if (sym_errors[i] != 0) fail($sformatf("symbol probe %0d: %0d outputs differ from the model", i, sym_errors[i]));
  for (int i = 0; i < dop_probes; i++) begin
    if (dop_errors[i] != 0) fail($sformatf("Doppler phase probe %0d: %0d steps wrong", i, dop_errors[i]));
    if (dop_checked[i] == 0) fail($sformatf("Doppler phase probe %0d checked nothing", i));
  end
endfunction

function automatic void check_truth(int probe, longint min_samples);
  $display("code probe %0d: %0d samples, largest distance from the stimulus %0.4f chip, %0d over %0.3f", probe,
           truth_samples[probe], truth_max[probe], truth_misses[probe], truth_bound);
  if (truth_samples[probe] < min_samples)
    fail($sformatf("code probe %0d compared %0d samples with the stimulus, %0d wanted", probe, truth_samples[probe],
                   min_samples));
  if (truth_misses[probe] != 0)
    fail($sformatf("code probe %0d: code phase more than %0.3f chip from the stimulus in %0d samples (largest %0.4f)",
                   probe, truth_bound, truth_misses[probe], truth_max[probe]));
endfunction
