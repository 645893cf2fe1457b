// Top level, small build: telecommand at SF 12 from the ADC to records in memory
`timescale 1ns / 1ps
`define GB_WATCHDOG 26000000
`define GB_MEM_SEED 14
module tb_top_tc_sf12_small;
  `include "gb_top_env.svh"
  `include "gb_tc_env.svh"

  initial begin
    int stream;
    bit reached;
    int first[14];

    if (gbt_self_test(0) != 0) fail("telecommand model self-test failed");
    stream = gbt_stream_new();
    source[0] = make_tc_source(0, stream, 41, 5.0, 2100.0, 210.25, 12, 3);
    source_on[0] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;
    mem.b_stall = 20;
    mem.b_delay_max = 8;

    hard_reset();
    tc_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_2000);
    tc_config(0, 12, 1'b0, 1'b1, 1'b0);
    dma_start();
    channel_start(0);
    wait_tc_lock(0, 6000000, reached);
    if (!reached) tc_finish();

    // error detection, randomized CLTUs
    void'(extend_stream(0));
    first[0] = send_cltu(0, 20, 101, 1'b1);
    gbt_idle(stream, 40);
    first[1] = send_cltu(0, 35, 102, 1'b1);
    gbt_flip(stream, codeblock_bit(0, first[1] + 2, 17));
    gbt_idle(stream, 40);
    first[2] = send_cltu(0, 14, 103, 1'b1, 1'b1);
    gbt_idle(stream, 40);
    first[3] = send_cltu(0, 7, 104, 1'b1);
    first[4] = send_cltu(0, 14, 105, 1'b1);
    gbt_idle(stream, 40);

    // one error in the start sequence, missed without the tolerance
    first[5] = send_cltu(0, 14, 106, 1'b1);
    gbt_flip(stream, codeblock_bit(0, first[5], -11));
    gbt_idle(stream, 40);

    // one piece exactly, one codeblock into a second piece, and three pieces
    first[6] = send_cltu(0, 146 * 7, 107, 1'b1);
    gbt_idle(stream, 40);
    first[7] = send_cltu(0, 147 * 7, 108, 1'b1);
    gbt_idle(stream, 40);
    first[8] = send_cltu(0, 300 * 7, 109, 1'b1);
    gbt_idle(stream, 40);
    wait_sent(0);

    expect_cltu(0, 0, first[0], 3, TC_END_TAIL);
    expect_cltu(0, 1, first[1], 5, TC_END_REJECT, 0, 2);
    expect_cltu(0, 2, first[2], 2, TC_END_TAIL);
    expect_cltu(0, 3, first[3], 1, TC_END_TAIL);
    expect_cltu(0, 4, first[4], 2, TC_END_TAIL);
    expect_cltu(0, 5, first[6], 146, TC_END_TAIL);
    expect_cltu(0, 6, first[7], 147, TC_END_TAIL);
    expect_cltu(0, 7, first[8], 300, TC_END_TAIL);
    expect_tc_counters(0, 8, 603, 0, 1, 0, 0);

    // The receiver may sit on either carrier phase, so only the difference
    // between the inverted CLTU and the others is known.
    for (int k = 0; k < 8; k++)
      if ((cltu_invert(0, k) == cltu_invert(0, 0)) != (k != 2))
        fail($sformatf("CLTU %0d: polarity bit %0d, CLTU 0 has %0d", k, cltu_invert(0, k), cltu_invert(0, 0)));

    // single-error correction with the start tolerance, plain CLTUs
    tc_commit(0, tc_sf_word(12, 1'b1, 1'b0, 1'b1));
    tc_run(5000, 1000);
    wait_tc_lock(0, 3000000, reached);
    void'(extend_stream(0));
    first[9] = send_cltu(0, 28, 110, 1'b0);
    gbt_flip(stream, codeblock_bit(0, first[9], 9));
    gbt_flip(stream, codeblock_bit(0, first[9] + 2, 60));
    gbt_idle(stream, 40);
    first[10] = send_cltu(0, 14, 111, 1'b0);
    gbt_flip(stream, codeblock_bit(0, first[10], -5));
    gbt_idle(stream, 40);

    // a double error, and a tail with one error, both rejected
    first[11] = send_cltu(0, 21, 112, 1'b0);
    gbt_flip(stream, codeblock_bit(0, first[11] + 1, 3));
    gbt_flip(stream, codeblock_bit(0, first[11] + 1, 40));
    gbt_idle(stream, 40);
    first[12] = send_cltu(0, 14, 113, 1'b0);
    gbt_flip(stream, codeblock_bit(0, first[12] + 1, 64 + 30));
    gbt_idle(stream, 40);
    first[13] = send_cltu(0, 21, 114, 1'b0, 1'b1);
    gbt_flip(stream, codeblock_bit(0, first[13] + 1, 33));
    gbt_idle(stream, 40);
    wait_sent(0);

    expect_cltu(0, 8, first[9], 4, TC_END_TAIL, 2);
    expect_cltu(0, 9, first[10], 2, TC_END_TAIL);
    expect_cltu(0, 10, first[11], 3, TC_END_REJECT, 0, 1);
    expect_cltu(0, 11, first[12], 2, TC_END_REJECT);
    expect_cltu(0, 12, first[13], 3, TC_END_TAIL, 1);
    expect_tc_counters(0, 13, 615, 3, 3, 0, 0);
    if (cltu_invert(0, 12) == cltu_invert(0, 8)) fail("CLTU 12 was sent inverted but has the polarity of CLTU 8");
    tc_finish();
  end
endmodule
