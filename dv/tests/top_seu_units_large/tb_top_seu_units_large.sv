// Top level, large build: illegal states in frame sync and the Viterbi decoder while both channels deliver
`timescale 1ns / 1ps
`define GB_WATCHDOG 22000000
`define GB_MEM_SEED 20
`define GB_SEU_SEED 20
module tb_top_seu_units_large;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 16;

  // which channels left TRACK since the mark was cleared
  bit left_track[2] = '{1'b0, 1'b0};

  always @(posedge clk) begin
    if (dut.u_core.g_ch[0].u_rx.seq_state != 3'(SEU_SEQ_TRACK)) left_track[0] <= 1'b1;
    if (dut.u_core.g_ch[1].u_rx.seq_state != 3'(SEU_SEQ_TRACK)) left_track[1] <= 1'b1;
  end

  task automatic both_in_track(string when);
    int state;
    for (int c = 0; c < 2; c++) begin
      channel_state(c, state);
      if (state != SEU_SEQ_TRACK) fail($sformatf("%s: channel %0d in state %0d", when, c, state));
    end
  endtask

  // scoreboard and drop counts at the injection
  int missing_mark[2];
  int drops_mark  [2];

  task automatic mark();
    for (int c = 0; c < 2; c++) begin
      missing_mark[c] = gbm_sb_missing(ring_link[c]);
      drop_count(c, drops_mark[c]);
    end
    left_track = '{1'b0, 1'b0};
  endtask

  // after an upset: a channel that kept TRACK loses no frame without a drop
  // count, and a channel that reacquired delivers again with nothing repeated
  task automatic recover(string when);
    int matched[2];
    bit dropped[2];
    for (int c = 0; c < 2; c++) begin
      matched[c] = gbm_sb_matched(ring_link[c]);
      dropped[c] = left_track[c];
    end
    for (int c = 0; c < 2; c++) begin
      int drops;
      int lost;
      collect(1 << c, matched[c] + 2, 5000000);
      seu_check_no_repeat(c);
      drop_count(c, drops);
      lost = gbm_sb_missing(ring_link[c]) - missing_mark[c];
      drops -= drops_mark[c];
      if (!dropped[c] && lost > drops)
        fail($sformatf("%s: channel %0d kept TRACK but lost %0d frames for %0d drops", when, c, lost, drops));
    end
    $display("%s: channel 0 %s, channel 1 %s", when, dropped[0] ? "reacquired" : "kept TRACK",
             dropped[1] ? "reacquired" : "kept TRACK");
  endtask

  initial begin
    int link[2];

    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 201, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 202, 0);
    gbm_link_frames(link[0], 200);
    gbm_link_frames(link[1], 200);
    source[0] = make_source(link[0], 203, 3.0, 2400.0, 310.0, 12, 3);
    source[1] = make_source(link[1], 204, 3.0, -1300.0, 845.5, 12, 4);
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
    channel_start(1);
    collect(3, 2, 6000000);
    seu_expect_clean("both channels delivering");

    // frame sync context of channel 1
    both_in_track("before the frame sync upset");
    repeat (seu_rand(80000)) @(posedge clk);
    mark();
    @(negedge clk);
    left_track = '{1'b0, 1'b0};
    seu_allowed_units[SEU_UNIT_FSY] = 1'b1;
    dut.u_core.u_frame_sync.ctx_state[1] = 2'd3;
    $display("cycle %0d: frame sync context 1 state set to 3", cycle);
    repeat (200) @(posedge clk);
    seu_expect_illegal(SEU_UNIT_FSY, 1, "frame sync context 1 state 3");
    if (!left_track[1]) fail("channel 1 kept TRACK after its frame sync context was lost");
    if (left_track[0]) fail("channel 0 left TRACK after channel 1's frame sync upset");
    seu_clear_illegal("frame sync");
    recover("frame sync");

    // the Viterbi decoder's add-compare-select control, issuing while not busy
    both_in_track("before the Viterbi upset");
    repeat (seu_rand(80000)) @(posedge clk);
    mark();
    do @(negedge clk); while (dut.u_core.u_viterbi.acs_busy !== 1'b0);
    left_track = '{1'b0, 1'b0};
    seu_allowed_units[SEU_UNIT_VIT] = 1'b1;
    dut.u_core.u_viterbi.acs_issue = 1'b1;
    $display("cycle %0d: Viterbi issue flag set while idle", cycle);
    repeat (200) @(posedge clk);
    seu_expect_illegal(SEU_UNIT_VIT, 2, "Viterbi issue without busy");
    if (!left_track[0] && !left_track[1]) fail("no channel reacquired after the Viterbi upset");
    seu_clear_illegal("Viterbi");
    recover("Viterbi");

    seu_expect_clean("after recovery", 2);
    finish_test();
  end
endmodule
