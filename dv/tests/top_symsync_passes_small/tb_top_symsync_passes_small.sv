// Top level, small build: frames at CH_SF.SYM_PASSES 4 from the start, then SYM_PASSES 0 by a commit in TRACK
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
`define GB_MEM_SEED 9
module tb_top_symsync_passes_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam int FRAME_LEN = 16;
  localparam int VCID = 5;
  localparam int FRAMES = 40;
  localparam int SF = 12;
  localparam int FIRST_PASSES = 4;
  localparam int SECOND_PASSES = 0;
  localparam int HIST_LOG2 = 6;
  localparam int FRAMES_BEFORE = 4;
  localparam int FRAMES_AFTER = 5;

  // Symbol lock of the channel. The boundaries come from the symbol probe's
  // log, and the search time is the boundaries from the end of the last
  // restart or PULL_IN hold to the rise.
  int link;
  longint unsigned lock_rise[$];
  longint unsigned lock_search[$];
  longint unsigned lock_fall[$];
  logic lock_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) lock_q <= 1'b0;
    else begin
      if (dut.u_core.g_ch[0].u_rx.sym_lock && !lock_q) begin
        lock_rise.push_back(cycle);
        lock_search.push_back(longint'(search_start[0]));
      end
      if (!dut.u_core.g_ch[0].u_rx.sym_lock && lock_q) lock_fall.push_back(cycle);
      lock_q <= dut.u_core.g_ch[0].u_rx.sym_lock;
    end
  end

  function automatic int boundaries_between(longint unsigned first, longint unsigned last);
    int n = 0;
    foreach (boundary_cycle[0][i]) if (boundary_cycle[0][i] > first && boundary_cycle[0][i] <= last) n++;
    return n;
  endfunction

  function automatic int final_passes(int sym_passes);
    return 1 << (HIST_LOG2 + (sym_passes > 4 ? 4 : sym_passes));
  endfunction

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] data;
    int commits;
    int locks;
    int matched;
    int missing;
    int drops_before;
    int drops_after;

    if (gbm_selftest() != 0) fail("model self-test failed");
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, VCID, 29, 300);
    gbm_link_frames(link, FRAMES);
    source[0] = make_source(link, 43, 3.0, 1200.0, 517.5, SF, 7);
    source_on[0] = 1'b1;

    log_boundaries = 1'b1;
    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0800, link);
    channel_config(0, SF, FRAME_LEN, VCID);
    apb.write(ch_reg(0, REG_CH_SF), 32'(SF) | (32'(FIRST_PASSES) << SF_SYM_PASSES_LSB));
    apb.read(ch_reg(0, REG_CH_SF), data);
    if (data != (32'(SF) | (32'(FIRST_PASSES) << SF_SYM_PASSES_LSB)))
      fail($sformatf("CH_SF reads 0x%08h after the write", data));
    dma_start();
    channel_start(0);
    commits = commit_cycle[0].size();
    wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 5,000,000 cycles");
      check_probes();
      finish_test();
    end

    // lock after the long final level, then frames
    collect(1, FRAMES_BEFORE, 3000000);
    if (lock_rise.size() == 0) fail($sformatf("no symbol lock at SYM_PASSES %0d", FIRST_PASSES));
    else begin
      int n = boundaries_between(lock_search[0], lock_rise[0]);
      $display("SYM_PASSES %0d: first lock at cycle %0d, %0d boundaries after the search began at cycle %0d",
               FIRST_PASSES, lock_rise[0], n, lock_search[0]);
      // level 0 waits up to a symbol for position 0 after a hold
      if (n < final_passes(FIRST_PASSES) || n > final_passes(FIRST_PASSES) + 1)
        fail($sformatf("lock %0d boundaries after the search began, %0d expected", n, final_passes(FIRST_PASSES)));
    end
    check_gaps(0);
    matched = gbm_sb_matched(link);
    missing = gbm_sb_missing(link);
    drop_count(0, drops_before);

    // the second commit in TRACK changes only SYM_PASSES and restarts the search
    commits = commit_cycle[0].size();
    locks = lock_rise.size();
    apb.write(ch_reg(0, REG_CH_SF), 32'(SF) | (32'(SECOND_PASSES) << SF_SYM_PASSES_LSB));
    apb.read(ch_reg(0, REG_CH_CTRL), data);
    apb.write(ch_reg(0, REG_CH_CTRL), data | (32'h1 << CH_CTRL_COMMIT));
    repeat (40 * SF * 28) @(posedge clk);
    if (commit_cycle[0].size() != commits + 1)
      fail($sformatf("%0d reg_commit_apply pulses after the SYM_PASSES commit, 1 expected",
                     commit_cycle[0].size() - commits));
    else begin
      if (commit_passes[0][commits] != SECOND_PASSES)
        fail($sformatf("SYM_PASSES %0d at the apply pulse, %0d expected", commit_passes[0][commits], SECOND_PASSES));
      if (commit_sf[0][commits] != SF) fail($sformatf("SF %0d at the apply pulse", commit_sf[0][commits]));
      if (lock_fall.size() == 0 || lock_fall[$] < commit_cycle[0][commits] ||
          lock_fall[$] > commit_cycle[0][commits] + 2)
        fail("symbol lock did not fall with the apply pulse");
    end

    collect(1, matched + FRAMES_AFTER, 3000000);
    if (lock_rise.size() != locks + 1)
      fail($sformatf("%0d symbol locks after the SYM_PASSES commit, 1 expected", lock_rise.size() - locks));
    else if (commit_cycle[0].size() > commits) begin
      int n = boundaries_between(lock_search[locks], lock_rise[locks]);
      $display("SYM_PASSES %0d: lock %0d cycles and %0d boundaries after the apply pulse", SECOND_PASSES,
               lock_rise[locks] - commit_cycle[0][commits], n);
      if (lock_search[locks] < commit_cycle[0][commits] || lock_search[locks] > commit_cycle[0][commits] + 2)
        fail($sformatf("the search after the commit began at cycle %0d, apply pulse at %0d", lock_search[locks],
                       commit_cycle[0][commits]));
      // in TRACK nothing holds the search, so level 0 counts from the first chip
      if (n != final_passes(SECOND_PASSES))
        fail($sformatf("lock %0d boundaries after the commit, %0d expected", n, final_passes(SECOND_PASSES)));
    end
    read_status(0, status);
    if (!status[CH_STATUS_SYM_LOCK] || !status[CH_STATUS_FRAME_LOCK])
      fail($sformatf("status 0x%04h at the end, symbol and frame lock expected", status[13:0]));

    // The restart may lose the frame in progress, one whose marker passes
    // during the relock and node sync, and the frame that frame sync takes in
    // VERIFY. Any other loss must be in a drop counter.
    repeat (3000) @(posedge clk);
    ring_drain(0, 0);
    drop_count(0, drops_after);
    if (gbm_sb_errors(link) != 0) fail($sformatf("%0d records never sent or repeated", gbm_sb_errors(link)));
    if (gbm_sb_missing(link) - missing > drops_after - drops_before + 3)
      fail($sformatf("%0d frames missing after the commit, %0d dropped", gbm_sb_missing(link) - missing,
                     drops_after - drops_before));
    $display("%0d frames delivered, %0d missing after the commit restart", gbm_sb_matched(link),
             gbm_sb_missing(link) - missing);
    check_probes();
    finish_test();
  end
endmodule
