// Top level, small build: telecommand at SF 2,046 from the ADC to records in memory
`timescale 1ns / 1ps
`define GB_WATCHDOG 75000000
`define GB_MEM_SEED 15
module tb_top_tc_sf2046_small;
  `include "gb_top_env.svh"
  `include "gb_tc_env.svh"

  localparam int SF = 2046;

  initial begin
    int stream;
    bit reached;
    int first[3];

    stream = gbt_stream_new();
    source[0] = make_tc_source(0, stream, 2046, 0.0, 900.0, 233.3, SF, 611);
    source_on[0] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;

    // SYM_PASSES 0 and 11-chip dumps, as at SF 2,046 elsewhere, to keep the
    // edge search near 14 million cycles
    hard_reset();
    tc_ring_setup(RING_CH0, 32'h4000_0000, 32'h0000_0800);
    tc_config(0, SF, 1'b1, 1'b1, 1'b0, 0);
    apb.write(ch_reg(0, REG_CH_TRK), REG_CH_TRK_RST | (32'd11 << TRK_DUMP_LEN_LSB));
    dma_start();
    channel_start(0);
    wait_tc_lock(0, 40000000, reached, 50000);
    if (!reached) tc_finish();

    // A bit lasts 54,600 cycles, so three short CLTUs with little idle:
    // a corrected one, an inverted one and one right behind its tail.
    void'(extend_stream(0, 8));
    first[0] = send_cltu(0, 7, 201, 1'b1);
    gbt_flip(stream, codeblock_bit(0, first[0], 44));
    gbt_idle(stream, 16);
    first[1] = send_cltu(0, 10, 202, 1'b1, 1'b1);
    first[2] = send_cltu(0, 5, 203, 1'b1);
    wait_sent(0, 4);

    expect_cltu(0, 0, first[0], 1, TC_END_TAIL, 1);
    expect_cltu(0, 1, first[1], 2, TC_END_TAIL);
    expect_cltu(0, 2, first[2], 1, TC_END_TAIL);
    if (cltu_invert(0, 1) == cltu_invert(0, 0) || cltu_invert(0, 2) != cltu_invert(0, 0))
      fail($sformatf("polarity bits %0d %0d %0d, the second CLTU alone was sent inverted", cltu_invert(0, 0),
                     cltu_invert(0, 1), cltu_invert(0, 2)));
    expect_tc_counters(0, 3, 4, 1, 0, 0, 0);
    tc_finish();
  end
endmodule
