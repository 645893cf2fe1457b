// Top level, small build: telecommand through a loss of signal in mid-CLTU and commits of the link mode in TRACK
`timescale 1ns / 1ps
`define GB_WATCHDOG 26000000
`define GB_MEM_SEED 17
module tb_top_tc_events_small;
  `include "gb_top_env.svh"
  `include "gb_tc_env.svh"

  // LOCK_OUT 0: lock goes after 4 net bad intervals, about 11,000 cycles
  // at SF 12, so that the loss of signal ends the CLTU before the codeblock
  // it cuts is complete and can be rejected.
  localparam logic [31:0] LOOP2_FAST_OUT = REG_CH_LOOP2_RST & 32'h0FFF_FFFF;

  initial begin
    int stream[2];
    bit reached;
    int first[8];
    int cause;
    int state;
    chandle quiet;

    stream[0] = gbt_stream_new();
    source[0] = make_tc_source(0, stream[0], 61, 5.0, 1500.0, 321.0, 12, 6);
    source_on[0] = 1'b1;
    mem.aw_stall = 15;
    mem.w_stall = 15;

    // the channel starts in AOS mode and reaches TRACK on idle bits
    hard_reset();
    tc_ring_setup(RING_CH0, 32'h2000_0000, 32'h0000_1000);
    channel_config(0, 12, 16, 3);
    apb.write(ch_reg(0, REG_CH_LOOP2), LOOP2_FAST_OUT);
    dma_start();
    channel_start(0);
    wait_tc_lock(0, 6000000, reached);
    if (!reached) tc_finish();
    tc_run(100000);
    expect_tc_counters(0, 0, 0, 0, 0, 0, 0);

    // commit from AOS to telecommand in TRACK
    tc_commit(0, tc_sf_word(12, 1'b1, 1'b1, 1'b0));
    tc_run(5000, 1000);
    wait_tc_lock(0, 3000000, reached);
    void'(extend_stream(0));
    first[0] = send_cltu(0, 35, 401, 1'b1);
    gbt_idle(stream[0], 40);

    // A commit of unchanged words in mid-CLTU restarts nothing, and a
    // commit back to AOS mode ends the next CLTU with cause COMMIT.
    first[1] = send_cltu(0, 20 * 7, 402, 1'b1);
    gbt_idle(stream[0], 40);
    wait_accepted(0, 5 + 6);
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    wait_accepted(0, 5 + 20);
    first[2] = send_cltu(0, 20 * 7, 403, 1'b1);
    gbt_idle(stream[0], 40);
    wait_accepted(0, 25 + 8);
    tc_commit(0, sf_word(12));
    wait_sent(0);
    expect_cltu(0, 0, first[0], 5, TC_END_TAIL);
    expect_cltu(0, 1, first[1], 20, TC_END_TAIL);
    expect_cltu(0, 2, first[2], 20, TC_END_COMMIT, 0, 8);

    // and back to telecommand, still in TRACK
    tc_commit(0, tc_sf_word(12, 1'b1, 1'b1, 1'b0));
    tc_run(5000, 1000);
    wait_tc_lock(0, 3000000, reached);
    void'(extend_stream(0));
    first[3] = send_cltu(0, 14, 404, 1'b1, 1'b1);
    gbt_idle(stream[0], 40);
    wait_sent(0);
    expect_cltu(0, 3, first[3], 2, TC_END_TAIL);
    expect_tc_counters(0, 4, 35, 0, 0, 0, 0);

    // Loss of signal two bits into codeblock 150 of a CLTU, with the AXI
    // slave stalled from codeblock 140: piece 0 waits in its slot and the
    // open piece holds codeblocks 146 to 149 in the other.
    void'(extend_stream(0));
    first[4] = send_cltu(0, 160 * 7, 405, 1'b1);
    gbt_idle(stream[0], 40);
    wait_accepted(0, 35 + 140);
    tc_poll_once();
    mem.aw_stall = 100;
    while (bit_on_air(0) < codeblock_bit(0, first[4] + 150, 2) - 100) tc_run(20000);
    while (bit_on_air(0) < codeblock_bit(0, first[4] + 150, 2)) @(posedge clk);
    quiet = gb_stim_new(62, 5.0, 0.0, 0.0, 0.0, 0.0, 12, 0, REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
    gb_stim_signal_off(quiet, 1);
    source[0] = quiet;
    do begin
      tc_run(2000, 2000);
      channel_state(0, state);
    end while (state == TC_STATE_TRACK && bit_on_air(0) < gbt_length(stream[0]) + 400);
    if (state == TC_STATE_TRACK) fail("channel still in TRACK long after the signal went");
    mem.aw_stall = 15;
    tc_run(100000);
    cause = cltu_cause(0, 4);
    if (cause != TC_END_TRACK_LOSS && cause != TC_END_SYM_LOSS)
      fail($sformatf("CLTU 4 ended with cause %0d after the loss of signal, TRACK_LOSS or SYM_LOSS expected", cause));
    if (cause != gb_tc_deliver_pkg::cltu_model_cause(0, 4))
      fail($sformatf("CLTU 4 ended with cause %0d, the model gives %0d from the decoder's ports", cause,
                     gb_tc_deliver_pkg::cltu_model_cause(0, 4)));
    expect_cltu(0, 4, first[4], 160, cause, 0, 150);
    expect_tc_counters(0, 5, 185, 0, 0, 0, 0);

    // the signal comes back on a new uplink, and the channel decodes again
    stream[1] = gbt_stream_new();
    source[0] = make_tc_source(0, stream[1], 63, 5.0, -2200.0, 800.0, 12, 9);
    wait_tc_lock(0, 8000000, reached);
    void'(extend_stream(0));
    first[5] = send_cltu(0, 28, 406, 1'b1);
    gbt_flip(stream[1], codeblock_bit(0, first[5] + 3, 50));
    gbt_idle(stream[1], 40);
    first[6] = send_cltu(0, 7, 407, 1'b1);
    gbt_idle(stream[1], 40);
    wait_sent(0);
    expect_cltu(0, 5, first[5], 4, TC_END_TAIL, 1);
    expect_cltu(0, 6, first[6], 1, TC_END_TAIL);
    expect_tc_counters(0, 7, 190, 1, 0, 0, 0);
    tc_finish();
  end
endmodule
