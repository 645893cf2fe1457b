// Weak-signal search through the FFT engine, bit for bit against the model
`timescale 1ns / 1ps

module tb_weak_search;
  import gb_weak_tb_pkg::*;

  localparam longint WATCHDOG = 9_000_000;

  `include "gb_weak_bench.svh"

  assign arb_fll_req = seq_fll_req;

  initial begin
    bit seen;
    int stored0;
    int skipped0;
    int fails0;
    int visits0;

    for (int c = 0; c < NCH; c++) begin
      set_weak(c, 128, 4, 16'h0500, 1, 0, 0, 1);
      chip_on[c] = 1'b0;
    end
    acc_check_on = 1'b1;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (acc_instances != 1) fail($sformatf("%0d accumulator-shaped RAMs, one expected", acc_instances));

    // 1. alone for a detection and a verification dwell of Q = 4: nothing skipped
    chips_start(1, 11, -12.0, 5.0, 3000.0);
    set_weak(1, 128, 4, 16'h0500, 1, 0, 0, 1);
    repeat (40) @(posedge clk);
    seq_weak_req[1] <= 1'b1;
    wait_done(1, 1200000, seen);
    if (!seen) fail("alone: no done");
    else begin
      if (!weak_found) fail("alone: not found");
      else check_truth(1, "alone");
    end
    if (mon_skipped != 0) fail($sformatf("alone: %0d bits skipped", mon_skipped));
    if (mon_stored != 8) fail($sformatf("alone: %0d bits stored, 8 expected", mon_stored));
    abort_channel(1);
    repeat (20) @(posedge clk);

    // 2. an FLL job waiting at a bit start, with a large drift shift and the deliberate write
    stored0 = mon_stored;
    skipped0 = mon_skipped;
    fails0 = u_fft.u_fft_chk.wr_half_fails;
    set_weak(1, 128, 6, 16'h0500, 1, 0, 0, 0, 2046, 65535);
    repeat (10) @(posedge clk);
    seq_weak_req[1] <= 1'b1;
    while (mon_stored < stored0 + 2) @(posedge clk);
    repeat (20000) @(posedge clk);
    seq_fll_req[0] <= 1'b1;
    // one write into the running half, counted by the engine's checker
    u_fft.u_fft_chk.wr_half_expected = 1'b1;
    inject_armed <= 1'b1;
    @(posedge clk);
    while (inject_armed) @(posedge clk);
    repeat (2) @(posedge clk);
    u_fft.u_fft_chk.wr_half_expected = 1'b0;
    if (u_fft.u_fft_chk.wr_half_fails != fails0 + 1)
      fail($sformatf("write into the running half: checker counted %0d, expected %0d",
                     u_fft.u_fft_chk.wr_half_fails, fails0 + 1));
    wait_done(1, 2500000, seen);
    if (!seen) fail("FLL waiting: no done");
    $display("FLL waiting: %0d FLL jobs, %0d bits stored, %0d skipped", fll_jobs, mon_stored - stored0,
             mon_skipped - skipped0);
    if (fll_jobs != 1) fail($sformatf("FLL waiting: %0d FLL jobs served", fll_jobs));
    if (mon_skipped == skipped0) fail("FLL waiting: no bit skipped");
    if (fll_grant_cycle < 0) fail("FLL waiting: no FLL grant");
    abort_channel(1);
    repeat (20) @(posedge clk);

    // 3. commits during dwells: P, Q, alpha, SF and the aiding ratio change for
    // the second visit, and an SF below 2,046 ends the search at the third
    chip_on[1] = 1'b0;
    chips_start(1, 12, -60.0, -1.0, 0.0);
    set_weak(1, 128, 2, 16'h0800, 3, 5, 0, 1);
    repeat (10) @(posedge clk);
    visits0 = mon_visits;
    seq_weak_req[1] <= 1'b1;
    while (mon_visits == visits0 || gb_wk_bit(1) < 1) @(posedge clk);
    set_weak(1, 100, 3, 16'h0300, 3, 9, 0, 2, 4092, 30000);
    while (mon_visits < visits0 + 2 || gb_wk_bit(1) < 1) @(posedge clk);
    if (gb_wk_sf(1) != 4092) fail($sformatf("commit: second visit at SF %0d", gb_wk_sf(1)));
    set_weak(1, 100, 3, 16'h0300, 3, 9, 0, 2, 2000, 30000);
    wait_done(1, 3000000, seen);
    if (!seen) fail("commit: no done");
    else if (weak_found) fail("commit: found in noise");
    $display("commit: %0d visits", gb_wk_visit(1) + 1);
    abort_channel(1);
    repeat (20) @(posedge clk);

    // 4. aborts in each phase while the other channel's search waits and then runs
    chip_on[0] = 1'b0;
    chip_on[1] = 1'b0;
    chips_start(0, 21, -12.0, 7.5, -6000.0);
    chips_start(1, 22, -12.0, 3.0, 1500.0);
    set_weak(0, 128, 2, 16'h0500, 1, 2, 0, 1);
    set_weak(1, 128, 2, 16'h0500, 1, 12, 0, 1);
    repeat (10) @(posedge clk);
    seq_weak_req <= 2'b11;
    for (int phase = 0; phase < 4; phase++) begin
      automatic int c = phase % 2;
      automatic int other = 1 - c;
      while (!weak_grant[c]) @(posedge clk);
      wait_phase(c, phase);
      abort_channel(c);
      check_quiet_after_abort(c, other);
      if (!weak_grant[other]) fail($sformatf("phase %0d: channel %0d not served after the abort", phase, other));
      seq_weak_req[c] <= 1'b1;
    end
    // the last one runs to the end
    wait_done(0, 1500000, seen);
    if (!seen) fail("after the aborts: no done");
    else if (!weak_found) fail("after the aborts: not found");
    else check_truth(0, "after the aborts");
    abort_channel(0);
    abort_channel(1);
    repeat (100) @(posedge clk);
    if (fft_busy) fail("FFT memory still held at the end");

    // 5. a matched-filter pair waiting with none running, set while the
    // search is idle, is an illegal state, flagged for one cycle with no
    // channel faulted, as no channel asks for the search
    @(negedge clk);
    mon.upset_expected = 1'b1;
    u_weak.u_pmf.pmf_waiting = 1'b1;
    #1;
    if (!weak_illegal || weak_fault != '0)
      fail($sformatf("matched-filter upset: illegal %b fault %b", weak_illegal, weak_fault));
    @(negedge clk);
    if (weak_illegal || u_weak.u_pmf.pmf_waiting || weak_fault != '0)
      fail($sformatf("matched-filter upset not cleared: illegal %b waiting %b fault %b", weak_illegal,
                     u_weak.u_pmf.pmf_waiting, weak_fault));
    mon.upset_expected = 1'b0;
    repeat (20) @(posedge clk);
    if (fft_busy) fail("FFT memory held after the matched-filter upset");

    $display("monitor: %0d searches, %0d visits, %0d stored, %0d skipped, %0d decisions, %0d cell checks",
             mon_searches, mon_visits, mon_stored, mon_skipped, mon_decisions, acc_checks);
    $display("         %0d point writes, %0d bin reads, %0d transforms, %0d done, %0d aborts", mon_writes, mon_reads,
             mon_transforms, mon_done, mon_aborts);
    if (mon_decisions == 0 || acc_checks == 0) fail("no decision or cell check made");
    if (mon_late_requests != 0 || mon_late_code != 0)
      $display("deviations: %0d requests two cycles after the strobe, %0d visit code requests a cycle late",
               mon_late_requests, mon_late_code);
    if (errors == 0 && mon_errors == 0) $display("TEST PASSED");
    else $error("%0d errors, %0d from the monitor", errors, mon_errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
