// Top level, small build: SF 12 to SF 24 by commit while tracking
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
module tb_top_rate_switch_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  // The signal is sent at SF 24 throughout. At SF 12 every sent symbol is
  // received as two, and after the switch as one. Dumps come at symbol
  // boundaries only.
  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 2401;
  localparam real DOPPLER_BOUND_HZ = 40.0;
  localparam int DUMP_SHIFT_LSB = 24;

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] irq_seen;
    real error_hz;
    longint unsigned written;
    longint apply_at;
    int before_switch;
    int probe;

    source[0] = make_track_source(241, 0.0, 1500.0, 0.0, 101.8, 24, 9, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];

    hard_reset();
    track_config(0, 12);
    channel_start(0);
    wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 5,000,000 cycles");
      check_probes();
      finish_test();
    end

    // symbol lock at SF 12 and a run of symbols before the switch
    repeat (30000) @(posedge clk);
    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    truth_on = 1'b1;
    repeat (60000) @(posedge clk);
    check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
    read_status(0, status);
    if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_SYM_LOCK])
      fail($sformatf("before the switch: status 0x%04h, TRACK with symbol lock expected", status[13:0]));
    // The start commit leaves CH_SF, CH_FRAME and CH_AOS at their reset
    // values, so it restarts nothing and gives no apply pulse.
    if (commit_cycle[0].size() != 0) fail($sformatf("%0d commit pulses before the switch, none expected",
                                                     commit_cycle[0].size()));

    // the switch: shadow writes, commit, apply at the next symbol boundary;
    // dumps double in length, so the dump shift goes up by one with the SF
    log_boundaries = 1'b1;
    apb.write(ch_reg(0, REG_CH_SF), sf_word(24));
    apb.write(ch_reg(0, REG_CH_LOOP0), LOOP0_DEFAULT | (32'd1 << DUMP_SHIFT_LSB));
    apb.read(ch_reg(0, REG_CH_SF), data);
    if (data !== sf_word(24)) fail($sformatf("CH_SF shadow reads 0x%08h after writing SF 24", data));
    if (commit_cycle[0].size() != 0) fail("a shadow write reached the channel without a commit");
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    written = cycle;
    read_status(0, status);
    if (!status[CH_STATUS_COMMIT_PENDING] && commit_cycle[0].size() == 0)
      fail("COMMIT_PENDING clear after the commit and before any apply");
    repeat (1000) @(posedge clk);
    read_status(0, status);
    if (status[CH_STATUS_COMMIT_PENDING]) fail("COMMIT_PENDING still set 1,000 cycles after the commit");
    if (commit_cycle[0].size() != 1) begin
      fail($sformatf("%0d commit pulses seen, 1 expected", commit_cycle[0].size()));
      apply_at = -1;
    end else begin
      apply_at = commit_cycle[0][0];
      $display("commit applied at cycle %0d, %0d cycles after the COMMIT write returned", apply_at,
               apply_at - longint'(written));
      if (commit_sf[0][0] != 24) fail($sformatf("SF %0d at the apply pulse, 24 expected", commit_sf[0][0]));
      if (!(apply_at - 1 inside {boundary_cycle[0]}))
        fail("the apply pulse does not follow a symbol boundary by one cycle");
      for (int i = 0; i < boundary_cycle[0].size(); i++)
        if (boundary_cycle[0][i] > longint'(written) && boundary_cycle[0][i] < apply_at - 1)
          fail($sformatf("boundary at cycle %0d passed without applying the pending commit", boundary_cycle[0][i]));
    end
    before_switch = 0;
    for (int i = 0; i < sym_cycle_log[0].size(); i++) if (sym_cycle_log[0][i] < apply_at) before_switch = i + 1;

    // tracking goes on across the switch, and symbol sync relocks at SF 24
    for (int step = 0; step < 12; step++) begin
      repeat (20000) @(posedge clk);
      check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
      read_status(0, status);
      if (int'(status[2:0]) != ST_TRACK)
        fail($sformatf("cycle %0d: channel left TRACK after the switch, status 0x%04h", cycle, status[13:0]));
    end
    truth_on = 1'b0;
    if (probe >= 0) check_truth(probe, 300000);
    else fail("no code probe on channel 0");
    read_status(0, status);
    if (!status[CH_STATUS_SYM_LOCK]) fail("no symbol lock at SF 24");

    if (before_switch < 100) fail($sformatf("only %0d soft symbols before the switch", before_switch));
    else check_decisions(0, before_switch - 100, 100, SYMBOL_SEED, SYMBOLS, 2, 0);
    if (sym_soft_log[0].size() - before_switch < 100)
      fail($sformatf("only %0d soft symbols after the switch", sym_soft_log[0].size() - before_switch));
    else check_decisions(0, sym_soft_log[0].size() - 100, 100, SYMBOL_SEED, SYMBOLS, 1, 0);

    read_irq(irq_seen);
    if (irq_seen[IRQ_LOCK_LOSS]) fail("lock-loss interrupt during the rate switch run");
    check_probes();
    finish_test();
  end
endmodule
