// Top level, small build: symbol edge at a random chip at SF 2,046 and SF 30,690
`timescale 1ns / 1ps
`define GB_WATCHDOG 34000000
module tb_top_symsync_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  // At SF 2,046 the edge search runs four levels of 64 symbols, about 14
  // million cycles, so the case runs to lock and checks the soft symbols. At
  // SF 30,690 lock needs five levels of 64 symbols of 819,200 cycles each, far
  // beyond a test run, so that case is cut to three symbols after PULL_IN and
  // checks the boundaries and the absence of early symbols against the model.
  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 2046;
  localparam int DUMP_LEN = 11;

  initial begin
    bit reached;
    logic [31:0] status;
    longint unsigned start;
    int m0_short;
    int m0_long;
    int first;
    int sent_before;

    // random first transition chips from the model's generator, fixed seed
    m0_short = 0;
    m0_long = 0;
    for (int k = 0; k < 16; k++) begin
      if (gb_trk_symbol(77, k) > 0) m0_short += 1 << k;
      if (gb_trk_symbol(78, k) > 0) m0_long += 1 << k;
    end
    m0_short = m0_short % 2046;
    m0_long = m0_long % 30690;
    $display("first transitions at chip %0d (SF 2,046) and %0d (SF 30,690)", m0_short, m0_long);

    // SF 2,046 to symbol lock
    source[0] = make_track_source(2046, 0.0, 900.0, 0.0, 233.3, 2046, m0_short, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    hard_reset();
    track_config(0, 2046, DUMP_LEN);
    channel_start(0);
    wait_state(0, ST_PULL_IN, 5000000, reached, 1000);
    if (!reached) fail("SF 2,046: no PULL_IN within 5,000,000 cycles");
    start = cycle;
    do begin
      repeat (50000) @(posedge clk);
      read_status(0, status);
    end while (reached && !status[CH_STATUS_SYM_LOCK] && cycle - start < 20000000);
    if (reached && !status[CH_STATUS_SYM_LOCK]) fail("SF 2,046: no symbol lock within 20,000,000 cycles");
    if (int'(status[2:0]) != ST_TRACK) fail($sformatf("SF 2,046: state %0d at symbol lock", status[2:0]));
    first = sym_soft_log[0].size();
    repeat (16 * 2046 * 27) @(posedge clk);
    if (sym_soft_log[0].size() - first < 12)
      fail($sformatf("SF 2,046: %0d soft symbols in 16 symbol times after lock", sym_soft_log[0].size() - first));
    else check_decisions(0, first, sym_soft_log[0].size() - first, SYMBOL_SEED, SYMBOLS, 1, 0);

    // SF 30,690, short
    source[0] = make_track_source(30690, 0.0, -700.0, 0.0, 901.1, 30690, m0_long, SYMBOLS, SYMBOL_SEED + 1);
    hard_reset();
    sent_before = sym_soft_log[0].size();
    track_config(0, 30690, 15);
    channel_start(0);
    wait_state(0, ST_PULL_IN, 5000000, reached, 1000);
    if (!reached) fail("SF 30,690: no PULL_IN within 5,000,000 cycles");
    else begin
      start = sym_boundaries[0];
      repeat (3 * 819200) @(posedge clk);
      $display("SF 30,690: %0d symbol boundaries in three symbol times", sym_boundaries[0] - start);
      if (sym_boundaries[0] - start < 2) fail("SF 30,690: fewer than two symbol boundaries in three symbol times");
      if (sym_soft_log[0].size() != sent_before) fail("SF 30,690: soft symbols sent before symbol lock");
    end
    check_probes();
    finish_test();
  end
endmodule
