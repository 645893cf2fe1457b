// Seeded detection dwells of the weak search for its detection and false-alarm figures
`timescale 1ns / 1ps

module tb_weak_trials;
  import gb_weak_tb_pkg::*;

  localparam longint WATCHDOG = 400_000_000;
  localparam real CHIP_GAIN_DB = 14.26;
  localparam real BIN_HZ = 1500.0;
  localparam int ALPHAS = 6;
  localparam int ALPHA_LIST[ALPHAS] = '{16'h0300, 16'h0400, 16'h0500, 16'h0600, 16'h0800, 16'h0A00};

  `include "gb_weak_bench.svh"

  assign arb_fll_req = seq_fll_req;

  // A trial is one detection dwell of one block at the centre sub-band, with
  // the code at a random place in the block and a random residual carrier.
  initial begin
    automatic real snr = -35.0;
    automatic int first = 0;
    automatic int trials = 4;
    automatic int bits = 16;
    automatic int alpha = 16'h0500;
    automatic int noise = 0;
    bit seen;

    void'($value$plusargs("snr=%f", snr));
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("trials=%d", trials));
    void'($value$plusargs("bits=%d", bits));
    void'($value$plusargs("alpha=%d", alpha));
    void'($value$plusargs("noise=%d", noise));
    mon_quiet = 1'b1;
    acc_check_on = 1'b1;
    for (int c = 0; c < NCH; c++) chip_on[c] = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);

    for (int t = first; t < first + trials; t++) begin
      automatic int seed = 7000 + t;
      automatic real target = 2.0 + 12.0 * real'((seed * 7919) % 1000) / 1000.0;
      automatic real doppler = -60000.0 + 120000.0 * real'((seed * 104729) % 1000) / 1000.0;
      automatic int want_h = int'($floor(2.0 * target + 0.5));
      automatic int want_b = (int'($floor(doppler / BIN_HZ + 0.5)) + 128) % 128;
      automatic int decisions;
      automatic logic [31:0] result;
      automatic int h;
      automatic int b;
      automatic int db;
      automatic bit hit;
      chip_on[1] = 1'b0;
      @(posedge clk);
      chips_start(1, seed, noise ? -200.0 : snr + CHIP_GAIN_DB, target, doppler);
      set_weak(1, 128, bits, alpha, 1, t % 64, 0, 0);
      repeat (10) @(posedge clk);
      decisions = mon_decisions;
      seq_weak_req[1] <= 1'b1;
      wait_done(1, longint'(bits + 4) * 60000, seen);
      if (!seen || mon_decisions != decisions + 1) begin
        fail($sformatf("trial %0d: no decision", t));
        abort_channel(1);
        continue;
      end
      result = 32'(gb_wk_decision(1, 0, 0));
      h = gb_wk_decision_info(1, 0, 5) >> 7;
      b = gb_wk_decision_info(1, 0, 5) & 127;
      db = (b - want_b + 128) % 128;
      hit = result[31] && h >= want_h - 1 && h <= want_h + 1 && (db <= 1 || db == 127);
      if (noise) begin
        // every cell holds noise alone: count the cells above the threshold of each alpha
        automatic int mean = gb_wk_decision(1, 0, 2);
        automatic int spread = gb_wk_decision(1, 0, 3);
        for (int k = 0; k < ALPHAS; k++) begin
          automatic int over = 0;
          for (int a = 0; a < 4096; a++)
            if (256 * longint'(gb_wk_cell(1, a)) > 256 * longint'(mean) + longint'(ALPHA_LIST[k]) * spread) over++;
          $display("CELLS weak trial %0d alpha %0d over %0d cells 4096", t, ALPHA_LIST[k], over);
        end
        $display("TRIAL weak noise trial %0d bits %0d pass %0d", t, bits, result[31]);
      end else begin
        $display("TRIAL weak snr %0.1f trial %0d bits %0d target %0.2f doppler %0.0f peak %0d %0d want %0d %0d pass %0d %s",
                 snr, t, bits, target, doppler, h, b, want_h, want_b, result[31], hit ? "DETECT" : "MISS");
      end
      abort_channel(1);
    end

    if (errors == 0 && mon_errors == 0) $display("TEST PASSED");
    else $error("%0d errors, %0d from the monitor", errors, mon_errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
