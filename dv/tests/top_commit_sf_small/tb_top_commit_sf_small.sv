// Top level, small build: a commit of SF 12 to 30 in TRACK keeps code and carrier phase on the stimulus
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
module tb_top_commit_sf_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  import gb_carrier_probe_pkg::*;

  // The signal is sent at SF 60, so every symbol of either rate lies inside
  // one sent symbol (five at SF 12, two at SF 30).
  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 6001;
  localparam int SENT_SF = 60;
  localparam int OLD_SF = 12;
  localparam int NEW_SF = 30;
  localparam real DOPPLER_HZ = 1500.0;
  localparam real DOPPLER_BOUND_HZ = 40.0;
  localparam int WINDOW = 150000;
  localparam int SETTLE_WINDOW = 30000;
  localparam int STEP = 10000;

  typedef struct {
    real carrier_mean;
    real carrier_low;
    real carrier_high;
    real code_mean;
    real code_low;
    real code_high;
  } window_t;

  int lock_faults = 0;

  // a window of phase samples, with the Doppler word and the locks checked as it runs
  task automatic measure(int cycles, output window_t w);
    logic [31:0] status;
    real error_hz;
    new_window();
    for (int done = 0; done < cycles; done += STEP) begin
      repeat (STEP) @(posedge clk);
      check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
      read_status(0, status);
      if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK]) begin
        lock_faults++;
        if (lock_faults <= 5)
          fail($sformatf("cycle %0d: status 0x%04h, TRACK with code and carrier lock expected", cycle,
                         status[13:0]));
      end
    end
    w.carrier_mean = carrier_sum / real'(count);
    w.carrier_low = carrier_low;
    w.carrier_high = carrier_high;
    w.code_mean = code_sum / real'(count);
    w.code_low = code_low;
    w.code_high = code_high;
  endtask

  function automatic void show(string name, window_t w);
    $display("%s: carrier %0.4f (%0.4f to %0.4f) cycle, code %0.4f (%0.4f to %0.4f) chip", name, w.carrier_mean,
             w.carrier_low, w.carrier_high, w.code_mean, w.code_low, w.code_high);
  endfunction

  function automatic real spread(real mean, real low, real high);
    return (high - mean > mean - low) ? high - mean : mean - low;
  endfunction

  // the window after the commit stays inside three times the noise seen before it
  function automatic void check_window(string name, window_t reference, window_t w);
    real carrier_bound = 3.0 * spread(reference.carrier_mean, reference.carrier_low, reference.carrier_high) + 0.01;
    real code_bound = 3.0 * spread(reference.code_mean, reference.code_low, reference.code_high) + 0.01;
    real carrier_step = spread(reference.carrier_mean, w.carrier_low, w.carrier_high);
    real code_step = spread(reference.code_mean, w.code_low, w.code_high);
    $display("%s: carrier up to %0.4f cycle from before (bound %0.4f), code up to %0.4f chip (bound %0.4f)", name,
             carrier_step, carrier_bound, code_step, code_bound);
    if (carrier_step > carrier_bound)
      fail($sformatf("%s: carrier phase moved %0.4f cycle from its mean before the commit, bound %0.4f", name,
                     carrier_step, carrier_bound));
    if (code_step > code_bound)
      fail($sformatf("%s: code phase moved %0.4f chip from its mean before the commit, bound %0.4f", name,
                     code_step, code_bound));
  endfunction

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] irq_seen;
    longint unsigned written;
    longint apply_at;
    window_t quiet;
    window_t settling;
    window_t after;
    int before_switch;
    int pulses;
    int probe;

    source[0] = make_track_source(601, 0.0, DOPPLER_HZ, 0.0, 211.6, SENT_SF, 17, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];
    stim_phase = 0.25;
    stim_doppler = DOPPLER_HZ;
    stim_rate = 0.0;

    hard_reset();
    track_config(0, OLD_SF);
    channel_start(0);
    wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 5,000,000 cycles");
      check_probes();
      finish_test();
    end

    // carrier settled and symbol lock at SF 12
    repeat (170000) @(posedge clk);
    for (int i = 0; i < 60; i++) begin
      read_status(0, status);
      if (status[CH_STATUS_SYM_LOCK]) break;
      repeat (10000) @(posedge clk);
    end
    if (!status[CH_STATUS_SYM_LOCK]) fail($sformatf("no symbol lock at SF %0d before the commit", OLD_SF));
    apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    if (probe < 0) fail("no code probe on channel 0");
    code_probe = probe;
    truth_on = 1'b1;
    watch_on = 1'b1;
    measure(WINDOW, quiet);
    show("before the commit", quiet);

    // new SF and one more step of dump shift, then COMMIT
    pulses = commit_cycle[0].size();
    log_boundaries = 1'b1;
    apb.write(ch_reg(0, REG_CH_SF), sf_word(NEW_SF));
    apb.write(ch_reg(0, REG_CH_LOOP0), LOOP0_DEFAULT | (32'd1 << LOOP0_DUMP_SHIFT_LSB));
    apb.read(ch_reg(0, REG_CH_CTRL), data);
    apb.write(ch_reg(0, REG_CH_CTRL), data | (32'h1 << CH_CTRL_COMMIT));
    written = cycle;
    measure(SETTLE_WINDOW, settling);
    show("first 30,000 cycles after the commit", settling);
    measure(WINDOW, after);
    show("next 150,000 cycles", after);

    // exactly one restart, one cycle after a boundary, on the new SF
    if (commit_cycle[0].size() != pulses + 1) begin
      fail($sformatf("%0d reg_commit_apply pulses after the SF commit, 1 expected", commit_cycle[0].size() - pulses));
      apply_at = -1;
    end else begin
      apply_at = commit_cycle[0][pulses];
      $display("commit applied at cycle %0d, %0d cycles after the COMMIT write returned", apply_at,
               apply_at - longint'(written));
      if (commit_sf[0][pulses] != NEW_SF)
        fail($sformatf("SF %0d at the apply pulse, %0d expected", commit_sf[0][pulses], NEW_SF));
      if (!(apply_at - 1 inside {boundary_cycle[0]}))
        fail("the apply pulse does not follow a symbol boundary by one cycle");
      if (apply_at - longint'(written) > 2 * OLD_SF * 28)
        fail("the commit waited more than a symbol for its boundary");
    end
    check_window("first 30,000 cycles after the commit", quiet, settling);
    check_window("next 150,000 cycles", quiet, after);

    // symbol sync relocks on the new rate
    for (int i = 0; i < 40; i++) begin
      read_status(0, status);
      if (status[CH_STATUS_SYM_LOCK]) break;
      repeat (10000) @(posedge clk);
    end
    truth_on = 1'b0;
    watch_on = 1'b0;
    if (!status[CH_STATUS_SYM_LOCK]) fail($sformatf("no symbol lock at SF %0d after the commit", NEW_SF));
    repeat (100000) @(posedge clk);

    before_switch = 0;
    for (int i = 0; i < sym_cycle_log[0].size(); i++) if (sym_cycle_log[0][i] < apply_at) before_switch = i + 1;
    if (before_switch < 100) fail($sformatf("only %0d soft symbols before the commit", before_switch));
    else check_decisions(0, before_switch - 100, 100, SYMBOL_SEED, SYMBOLS, SENT_SF / OLD_SF, 0);
    if (sym_soft_log[0].size() - before_switch < 100)
      fail($sformatf("only %0d soft symbols after the commit", sym_soft_log[0].size() - before_switch));
    else check_decisions(0, sym_soft_log[0].size() - 100, 100, SYMBOL_SEED, SYMBOLS, SENT_SF / NEW_SF, 0);

    if (probe >= 0) check_truth(probe, 300000);
    read_irq(irq_seen);
    if (irq_seen[IRQ_LOCK_LOSS]) fail("lock-loss interrupt across the SF commit");
    check_probes();
    finish_test();
  end
endmodule
