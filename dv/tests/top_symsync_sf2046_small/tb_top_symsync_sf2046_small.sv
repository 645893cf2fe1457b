// Top level, small build: symbol edge at a random chip at SF 2,046, run to lock
`timescale 1ns / 1ps
`define GB_WATCHDOG 28000000
module tb_top_symsync_sf2046_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  // The edge search runs four levels of 64 symbols, about 14 million cycles,
  // so this case runs to lock and then checks the soft symbols.
  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 2046;
  localparam int DUMP_LEN = 11;

  initial begin
    bit reached;
    logic [31:0] status;
    longint unsigned start;
    int m0;
    int first;

    // random first transition chip from the model's generator, fixed seed
    m0 = 0;
    for (int k = 0; k < 16; k++) if (gb_trk_symbol(77, k) > 0) m0 += 1 << k;
    m0 = m0 % 2046;
    $display("first transition at chip %0d", m0);

    source[0] = make_track_source(2046, 0.0, 900.0, 0.0, 233.3, 2046, m0, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    hard_reset();
    // SYM_PASSES 0, because 64 more passes of the final level would add 3.5 million cycles
    track_config(0, 2046, DUMP_LEN, 40, 1, REG_CH_LIMITS_RST, 0);
    channel_start(0);
    wait_state(0, ST_PULL_IN, 5000000, reached, 1000);
    if (!reached) fail("SF 2,046: no PULL_IN within 5,000,000 cycles");

    // lock, polled once a symbol
    start = cycle;
    do begin
      repeat (2046 * 27) @(posedge clk);
      read_status(0, status);
    end while (reached && !status[CH_STATUS_SYM_LOCK] && cycle - start < 20000000);
    if (reached && !status[CH_STATUS_SYM_LOCK]) fail("SF 2,046: no symbol lock within 20,000,000 cycles");
    if (int'(status[2:0]) != ST_TRACK) fail($sformatf("SF 2,046: state %0d at symbol lock", status[2:0]));

    // soft symbols after lock
    first = sym_soft_log[0].size();
    repeat (16 * 2046 * 27) @(posedge clk);
    if (sym_soft_log[0].size() - first < 12)
      fail($sformatf("SF 2,046: %0d soft symbols in 16 symbol times after lock", sym_soft_log[0].size() - first));
    else check_decisions(0, first, sym_soft_log[0].size() - first, SYMBOL_SEED, SYMBOLS, 1, 0);
    check_probes();
    finish_test();
  end
endmodule
