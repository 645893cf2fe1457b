// Top level, small build: symbol boundaries at SF 30,690 before lock
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
module tb_top_symsync_sf30690_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  // Lock needs five levels of 64 symbols of 819,200 cycles each, far beyond a
  // test run, so the case stops three symbols after PULL_IN. It checks the
  // boundaries and that no soft symbol is sent before lock.
  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 2047;

  initial begin
    bit reached;
    longint unsigned start;
    int m0;

    // random first transition chip from the model's generator, fixed seed
    m0 = 0;
    for (int k = 0; k < 16; k++) if (gb_trk_symbol(78, k) > 0) m0 += 1 << k;
    m0 = m0 % 30690;
    $display("first transition at chip %0d", m0);

    source[0] = make_track_source(30690, 0.0, -700.0, 0.0, 901.1, 30690, m0, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    hard_reset();
    // SYM_PASSES 0, because 64 more passes of the final level would add 52 million cycles
    track_config(0, 30690, 15, 40, 1, REG_CH_LIMITS_RST, 0);
    channel_start(0);
    wait_state(0, ST_PULL_IN, 5000000, reached, 1000);
    if (!reached) fail("SF 30,690: no PULL_IN within 5,000,000 cycles");
    else begin
      start = sym_boundaries[0];
      repeat (3 * 819200) @(posedge clk);
      $display("SF 30,690: %0d symbol boundaries in three symbol times", sym_boundaries[0] - start);
      if (sym_boundaries[0] - start < 2) fail("SF 30,690: fewer than two symbol boundaries in three symbol times");
      if (sym_soft_log[0].size() != 0) fail("SF 30,690: soft symbols sent before symbol lock");
    end
    check_probes();
    finish_test();
  end
endmodule
