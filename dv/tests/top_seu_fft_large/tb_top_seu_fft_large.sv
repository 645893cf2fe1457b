// Top level, large build: upsets of the FFT arbiter and engine while channel 1 acquires and channel 0 tracks
`timescale 1ns / 1ps
`define GB_WATCHDOG 30000000
`define GB_MEM_SEED 31
`define GB_SEU_SEED 31
module tb_top_seu_fft_large;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 16;
  localparam longint unsigned HOLD_LIMIT = 1 << 20;

  // channel 0 must keep TRACK through every FFT upset, and channel 1 must
  // restart its acquisition after each one
  bit ch0_left_track = 1'b0;
  bit ch1_aborted = 1'b0;

  always @(posedge clk) begin
    if (dut.u_core.g_ch[0].u_rx.seq_state != 3'(SEU_SEQ_TRACK)) ch0_left_track <= 1'b1;
    if (dut.u_core.g_ch[1].u_rx.seq_abort === 1'b1) ch1_aborted <= 1'b1;
  end

  // wait for a cycle that meets the condition, draining both rings meanwhile
  task automatic wait_for(string what, longint unsigned limit_cycles, ref bit condition);
    longint unsigned start = cycle;
    while (!condition && cycle - start < limit_cycles) begin
      @(posedge clk);
      if ((cycle - start) % 20000 == 0) seu_drain_all();
    end
    if (!condition) fail($sformatf("%s: not seen within %0d cycles", what, limit_cycles));
  endtask

  // the engine's owner and progress, every cycle
  bit ch1_transform;
  bit ch1_capture;
  bit engine_idle;

  always @(*) begin
    ch1_transform = dut.u_core.u_fft.arb_own_fll && dut.u_core.u_fft.fft_grant_chan == 1'b1 &&
        dut.u_core.u_fft.eng_issuing;
    ch1_capture = dut.u_core.u_fft.arb_own_fll && dut.u_core.u_fft.fft_grant_chan == 1'b1 &&
        !dut.u_core.u_fft.eng_run && dut.u_core.u_freq_acq.fqa_state == 3'd1;
    engine_idle = !dut.u_core.u_fft.arb_own_fll && !dut.u_core.u_fft.arb_own_weak && !dut.u_core.u_fft.eng_run;
  end

  task automatic restart_channel(int ch);
    apb.write(ch_reg(ch, REG_CH_CTRL), 32'h0);
    repeat (100) @(posedge clk);
    channel_start(ch);
  endtask

  // channel 0's missing frames and drop counts at the injection
  int missing_mark;
  int drops_mark;

  // after an upset: channel 0 kept TRACK without a gap, channel 1 aborted
  // its job, reacquires and delivers again with nothing repeated
  task automatic recover(string when, int count);
    int matched1;
    seu_expect_illegal(SEU_UNIT_FFT, count, when);
    if (!ch1_aborted) fail($sformatf("%s: channel 1 did not restart its acquisition", when));
    seu_clear_illegal(when);
    seu_unit_pulses[SEU_UNIT_FFT] = 0;
    matched1 = gbm_sb_matched(ring_link[1]);
    collect(2, matched1 + 2, 6000000);
    collect(1, gbm_sb_matched(ring_link[0]) + 1, 2000000);
    if (ch0_left_track) fail($sformatf("%s: channel 0 left TRACK", when));
    begin
      int drops;
      int lost;
      drop_count(0, drops);
      lost = gbm_sb_missing(ring_link[0]) - missing_mark;
      drops -= drops_mark;
      if (lost > drops) fail($sformatf("%s: channel 0 lost %0d frames for %0d drops", when, lost, drops));
    end
    seu_check_no_repeat(0);
    seu_check_no_repeat(1);
    $display("%s: channel 1 delivers again, channel 0 kept TRACK", when);
  endtask

  task automatic arm(int unsigned delay_range);
    missing_mark = gbm_sb_missing(ring_link[0]);
    drop_count(0, drops_mark);
    repeat (seu_rand(delay_range)) begin
      @(posedge clk);
    end
    @(negedge clk);
    ch0_left_track = 1'b0;
    ch1_aborted = 1'b0;
    seu_allowed_units[SEU_UNIT_FFT] = 1'b1;
  endtask

  initial begin
    int link[2];

    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 311, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 312, 0);
    gbm_link_frames(link[0], 400);
    gbm_link_frames(link[1], 400);
    source[0] = make_source(link[0], 313, 3.0, 1800.0, 220.0, 12, 2);
    source[1] = make_source(link[1], 314, 3.0, -2100.0, 575.5, 12, 6);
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

    // transform size out of range in the middle of channel 1's transform
    channel_start(1);
    wait_for("channel 1 transform", 3000000, ch1_transform);
    arm(100000);
    if (!ch1_transform) fail("channel 1's transform ended before the injection");
    `SEU_FLIP(dut.u_core.u_fft.eng_log2n, 0);
    $display("cycle %0d: transform size of channel 1's transform set to %0d", cycle, dut.u_core.u_fft.eng_log2n);
    repeat (2000) @(posedge clk);
    recover("transform size", 1);

    // run flag set while channel 1 captures: nothing to issue, and the
    // engine would take no more writes
    restart_channel(1);
    wait_for("channel 1 capture", 3000000, ch1_capture);
    arm(100000);
    if (!ch1_capture) fail("channel 1's capture ended before the injection");
    dut.u_core.u_fft.eng_run = 1'b1;
    $display("cycle %0d: engine run flag set in channel 1's capture", cycle);
    repeat (2000) @(posedge clk);
    recover("run flag in a capture", 2);

    // weak owner set in the arbiter while channel 1 captures: two owners
    restart_channel(1);
    wait_for("channel 1 capture", 3000000, ch1_capture);
    arm(100000);
    if (!ch1_capture) fail("channel 1's capture ended before the injection");
    dut.u_core.u_fft.u_arb.arb_own_weak = 1'b1;
    $display("cycle %0d: weak owner set in the arbiter during channel 1's capture", cycle);
    repeat (2000) @(posedge clk);
    recover("two owners", 3);

    // FLL owner set in the idle arbiter. It names the channel granted last,
    // and an abort of that channel would end it, so channel 0 reacquires
    // first and keeps TRACK after. Nobody releases the owner, channel 1's
    // request waits for the hold limit, and the fault that names channel 0 is
    // not passed on in TRACK.
    restart_channel(0);
    collect(1, gbm_sb_matched(ring_link[0]) + 2, 6000000);
    wait_for("idle engine", 100000, engine_idle);
    if (dut.u_core.u_fft.fft_grant_chan !== 1'b0) fail("the arbiter's last grant is not channel 0's");
    arm(1000);
    dut.u_core.u_fft.u_arb.arb_own_fll = 1'b1;
    $display("cycle %0d: FLL owner of channel %0d set in the idle arbiter", cycle, dut.u_core.u_fft.fft_grant_chan);
    restart_channel(1);
    repeat (HOLD_LIMIT + 2000) @(posedge clk);
    recover("phantom FLL owner", 4);

    seu_expect_clean("after recovery", 4);
    finish_test();
  end
endmodule
