// Top level, large build: illegal states in the code search and in one channel's sequencer
`timescale 1ns / 1ps
`define GB_WATCHDOG 20000000
`define GB_MEM_SEED 12
`define GB_SEU_SEED 12
module tb_top_seu_seq_large;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 16;

  // channel 1's sequencer state seen at the channel's port, every cycle
  int seq1_state;
  bit seq1_left_track = 1'b0;
  bit seq1_freq_acq = 1'b0;

  always @(posedge clk) begin
    seq1_state <= int'(dut.u_core.g_ch[1].u_rx.seq_state);
    if (dut.u_core.g_ch[1].u_rx.seq_state == 3'(SEU_SEQ_FREQ_ACQ)) seq1_freq_acq <= 1'b1;
    if (dut.u_core.g_ch[1].u_rx.seq_state != 3'(SEU_SEQ_TRACK)) seq1_left_track <= 1'b1;
  end

  // wait for a cycle in which the code search serves channel 1
  task automatic wait_search_serving(longint unsigned limit_cycles, output bit found);
    longint unsigned start = cycle;
    found = 1'b0;
    while (cycle - start < limit_cycles) begin
      @(posedge clk);
      if (dut.u_core.g_ch[1].u_rx.seq_state == 3'(SEU_SEQ_CODE_SEARCH) &&
          dut.u_core.u_code_search.srch_state inside {3'd1, 3'd2, 3'd3}) begin
        found = 1'b1;
        return;
      end
      if ((cycle - start) % 20000 == 0) ring_drain(RING_CH0, 0);
    end
  endtask

  initial begin
    int link[2];
    int matched0;
    int matched1;
    int state;
    bit found;

    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 121, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 122, 0);
    gbm_link_frames(link[0], 190);
    gbm_link_frames(link[1], 190);
    source[0] = make_source(link[0], 123, 3.0, 2200.0, 140.0, 12, 2);
    source[1] = make_source(link[1], 124, 3.0, -1700.0, 610.5, 12, 5);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;
    mem.b_delay_max = 6;

    hard_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link[0]);
    seu_ring_setup(RING_CH1, 32'h8000_1000, 32'h0000_0400, link[1]);
    channel_config(0, 12, FRAME_LEN, 1);
    channel_config(1, 12, FRAME_LEN, 2);
    dma_start();
    channel_start(0);
    collect(1, 2, 5000000);
    seu_expect_clean("channel 0 delivering, channel 1 off");

    // the code search while it serves channel 1
    channel_start(1);
    wait_search_serving(3000000, found);
    if (!found) fail("the code search never served channel 1");
    repeat (seu_rand(400)) @(posedge clk);
    @(negedge clk);
    if (dut.u_core.u_code_search.srch_state == 3'd0) fail("the code search job ended before the injection");
    seq1_freq_acq = 1'b0;
    seu_allowed_units[SEU_UNIT_SRCH] = 1'b1;
    dut.u_core.u_code_search.srch_state = 3'd7;
    $display("cycle %0d: code search state set to 7", cycle);
    repeat (5000) @(posedge clk);
    seu_expect_illegal(SEU_UNIT_SRCH, 1, "code search state 7");
    if (!seq1_freq_acq) fail("channel 1 did not return to FREQ_ACQ after the code search dropped its job");
    seu_clear_illegal("code search");

    // channel 1 reacquires by itself, channel 0 goes on without a gap
    matched0 = gbm_sb_matched(link[0]);
    collect(3, 2, 5000000);
    check_gaps(0);
    check_gaps(1);
    if (gbm_sb_matched(link[0]) < matched0 + 2) fail("channel 0 stalled while channel 1 reacquired");

    // channel 1's sequencer in TRACK
    channel_state(1, state);
    if (state != SEU_SEQ_TRACK) fail($sformatf("channel 1 in state %0d before the sequencer upset", state));
    repeat (seu_rand(60000)) @(posedge clk);
    matched0 = gbm_sb_matched(link[0]);
    matched1 = gbm_sb_matched(link[1]);
    @(negedge clk);
    if (dut.u_core.g_ch[1].u_rx.u_seq.state_q != 3'(SEU_SEQ_TRACK)) fail("channel 1 left TRACK before the injection");
    seq1_left_track = 1'b0;
    seu_allowed_units[SEU_UNIT_SEQ1] = 1'b1;
    dut.u_core.g_ch[1].u_rx.u_seq.state_q = 3'd7;
    $display("cycle %0d: channel 1 sequencer state set to 7", cycle);
    repeat (200) @(posedge clk);
    if (!seq1_left_track) fail("channel 1 stayed in TRACK after an illegal sequencer state");
    seu_expect_illegal(SEU_UNIT_SEQ1, 2, "channel 1 sequencer state 7");
    seu_clear_illegal("channel 1 sequencer");

    collect(1, matched0 + 3, 1500000);
    check_gaps(0);
    collect(2, matched1 + 2, 5000000);
    seu_check_no_repeat(1);
    check_gaps(0);

    seu_expect_clean("after recovery", 2);
    finish_test();
  end
endmodule
