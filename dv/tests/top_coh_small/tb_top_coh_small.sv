// Top level, small build: coherent S-band carrier across the TX soft reset and a hard reset in mid-traffic
`timescale 1ns / 1ps
`define GB_WATCHDOG 18000000
module tb_top_coh_small;
  `include "gb_top_env.svh"
  `include "gb_coh_top.svh"

  localparam real SNR_DB = 0.0;
  localparam real DOPPLER_HZ = -400.0e3;
  localparam real RATE_HZ_S = 300.0;
  localparam int AMP = 2047;
  localparam logic [31:0] TX_RUN = (32'h1 << TX_CTRL_ENABLE) | (32'h1 << TX_CTRL_SLAVE_EN);

  coh_words_t sband;
  coh_words_t sband_plan;
  coh_words_t reset_words;

  // A read whose setup cycle starts at the next edge, and the cycles it took.
  // The count starts half a cycle ahead of that edge, so it is rounded down.
  task automatic timed_read(logic [11:0] addr, logic [31:0] expected, string what, output longint taken);
    logic [31:0] data;
    bit slverr;
    realtime start;
    if (clk) @(negedge clk);
    start = $realtime;
    apb.transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    taken = longint'($rtoi(($realtime - start) / 12.207));
    if (slverr || data !== expected)
      fail($sformatf("%s: read of 0x%03h gave 0x%08h (pslverr %0d), 0x%08h expected", what, addr, data, slverr,
                     expected));
  endtask

  // return link on, then the plan words with coherence on, and the channel
  task automatic bring_up(string what);
    longint access;
    logic [31:0] data;
    bit slverr;
    bit reached;
    longint last_other;

    coh_exact_start(COH_ZERO, reset_words, 0, {what, ", reset words"});
    apb.write(REG_TX_AMP, 32'(AMP));
    apb.write(REG_TX_SF, 32'd12);
    apb.write(REG_TX_FRAME, 32'd8);
    coh_commit(TX_RUN, access);
    repeat (40000) @(posedge clk);
    coh_exact_report(5000);

    // a write to a carrier word while the commit is pending is refused
    coh_write(sband);
    coh_exact_start(COH_EXACT, sband, longint'(cycle) + 3, {what, ", plan words"});
    apb.write(REG_TX_CTRL, TX_RUN | (32'h1 << TX_CTRL_COMMIT));
    apb.transfer(1'b1, REG_TX_COH_CWORD, 32'h1234_5678, 4'hF, data, slverr);
    if (!slverr) fail($sformatf("%s: TX_COH_CWORD write taken while COH_PENDING is set", what));
    apb.read(REG_TX_STATUS, data);
    if (!data[TX_STATUS_COH_PENDING]) fail($sformatf("%s: COH_PENDING clear right after the commit", what));
    repeat (COH_EFFECT_MAX) @(posedge clk);
    apb.expect_read(REG_TX_COH_CWORD, 32'(sband.c));
    coh_status(1'b0, 1'b1, {what, ", coherence on before lock"});

    // the ramp of C and K until the channel locks, then following
    trans_old = sband_plan;
    trans_new = sband;
    trans_old_fixed = 1'b0;
    trans_effect = -1;
    trans_repay_ok = 1'b1;
    trans_repay = -1;
    trans_next_mode = COH_FOLLOW;
    trans_start = longint'(cycle);
    trans_on = 1'b1;
    coh_channel(0, DOPPLER_HZ);
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    coh_wait_state(0, ST_TRACK, 8000000, reached, last_other);
    repeat (4000) @(posedge clk);
    trans_on = 1'b0;
    if (!reached) begin
      fail($sformatf("%s: channel 0 did not reach TRACK with carrier lock", what));
      coh_exact_report(0);
      finish_test();
    end
    coh_exact_report(100000);
    if (trans_effect < 0) fail($sformatf("%s: the carrier did not start to follow in TRACK", what));
    else if (trans_effect < last_other - 10)
      fail($sformatf("%s: the carrier followed from cycle %0d, before TRACK (polled at %0d)", what, trans_effect,
                     last_other));
    else $display("cycle %0d: %s: the carrier follows channel 0", trans_effect, what);
    coh_status(1'b1, 1'b0, {what, ", following"});
    coh_phase_name = {what, ", following"};
    coh_follow_restart(coh_settled(0, longint'(cycle)));
  endtask

  initial begin
    longint first_taken;
    longint taken;
    logic [31:0] data;
    longint bad;

    sband = coh_plan(0, 240, 221, 64'd2034000, 64'd2200000);
    if (sband.c != 64'd464979402 || sband.k != 158)
      fail($sformatf("plan words C %0d K %0d differ from the specification's example", sband.c, sband.k));
    sband_plan = sband;
    sband_plan.en = 1'b0;
    reset_words = sband_plan;
    reset_words.sign = 1'b0;
    reset_words.c = 0;
    reset_words.k = 0;
    coh_amp = AMP;

    // the first access after reset takes one wait state
    hard_reset();
    timed_read(REG_TX_CARR_PHASE, 32'h0, "first access after reset", first_taken);
    timed_read(REG_TX_CARR_PHASE, 32'h0, "second access after reset", taken);
    if (first_taken != taken + 1)
      fail($sformatf("first access after reset took %0d cycles, the next %0d", first_taken, taken));
    coh_source(0, 2411, SNR_DB, DOPPLER_HZ, RATE_HZ_S, 0.66, 811.5);

    bring_up("first pass");
    coh_run(2600000);
    coh_follow_report("first pass, following", 1200);

    // TX soft reset with frames on air: pins at 0, P held at 0
    coh_mode = COH_IDLE;
    apb.write(REG_TX_CTRL, TX_RUN | (32'h1 << TX_CTRL_SRST));
    repeat (4) @(posedge clk);
    bad = 0;
    repeat (400) begin
      @(negedge clk);
      if (dac_i !== 12'h0 || dac_q !== 12'h0) bad++;
    end
    if (bad != 0) fail($sformatf("%0d DAC samples not 0 during the TX soft reset", bad));
    apb.read(REG_TX_STATUS, data);
    if (!data[TX_STATUS_IN_RESET]) fail($sformatf("TX_STATUS 0x%08h without IN_RESET in the soft reset", data));
    apb.expect_read(REG_TX_CARR_PHASE, 32'h0);

    // The read right after the release sees the phase of its access cycle,
    // the second cycle out of reset, in which P has taken one step of C.
    apb.write(REG_TX_CTRL, TX_RUN);
    timed_read(REG_TX_CARR_PHASE, 32'(sband.c), "first access after the TX soft reset", first_taken);
    if (first_taken != taken) fail($sformatf("first access after the TX soft reset took %0d cycles, not %0d",
                                             first_taken, taken));
    coh_status(1'b1, 1'b0, "after the TX soft reset");

    // the modulator's first frame starts 1,023 chips after the release
    repeat (40000) @(posedge clk);
    coh_mode = COH_FOLLOW;
    coh_phase_name = "after the TX soft reset";
    coh_follow_restart(longint'(cycle));
    coh_run(1000000);
    coh_follow_report("after the TX soft reset", 900);

    // hard reset in mid-traffic: registers at reset, pins at 0 until enabled
    coh_mode = COH_IDLE;
    hard_reset();
    timed_read(REG_TX_CARR_PHASE, 32'h0, "first access after the second reset", first_taken);
    if (first_taken != taken + 1)
      fail($sformatf("first access after the second reset took %0d cycles, %0d expected", first_taken, taken + 1));
    apb.expect_read(REG_TX_COH_CTRL, 32'h0);
    apb.expect_read(REG_TX_COH_CWORD, 32'h0);
    bad = dac_on_samples;
    repeat (2000) @(posedge clk);
    if (dac_on_samples != bad) fail("DAC output after the hard reset before the transmitter was enabled");

    bring_up("after the hard reset");
    coh_run(2100000);
    coh_follow_report("after the hard reset, following", 700);

    coh_summary();
    finish_test();
  end
endmodule
