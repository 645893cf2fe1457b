// Top level, small build: commits of unchanged channel registers while frames flow in TRACK
`timescale 1ns / 1ps
`define GB_WATCHDOG 7000000
`define GB_MEM_SEED 7
module tb_top_commit_track_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam int FRAME_LEN = 16;
  localparam int VCID = 5;
  localparam int FRAMES = 70;
  localparam int SF = 12;
  localparam int COMMITS = 7;
  localparam int COMMIT_GAP = 96000;
  localparam int POLL = 3000;
  localparam real CYCLES_PER_CHIP = 81.92 / 3.069;
  localparam real DOPPLER_BOUND_HZ = 40.0;
  localparam logic [31:0] LOCKS = (32'h1 << CH_STATUS_CODE_LOCK) | (32'h1 << CH_STATUS_CARR_LOCK) |
      (32'h1 << CH_STATUS_SYM_LOCK) | (32'h1 << CH_STATUS_FRAME_LOCK) | (32'h1 << CH_STATUS_NODE_LOCK);

  localparam logic [7:0] shadowed[11] = '{
      REG_CH_SF, REG_CH_SRCH, REG_CH_THETA, REG_CH_SRCH_CODE, REG_CH_FLL, REG_CH_LOOP0, REG_CH_LOOP1,
      REG_CH_LOOP2, REG_CH_TRK, REG_CH_FRAME, REG_CH_AOS
  };

  int link;
  int lock_faults = 0;
  int pending_seen = 0;

  // every shadowed word written back as it reads, then COMMIT
  task automatic rewrite_commit(int ch);
    logic [31:0] data;
    logic [31:0] status;
    longint unsigned start;
    foreach (shadowed[i]) begin
      apb.read(ch_reg(ch, shadowed[i]), data);
      apb.write(ch_reg(ch, shadowed[i]), data);
    end
    apb.read(ch_reg(ch, REG_CH_CTRL), data);
    apb.write(ch_reg(ch, REG_CH_CTRL), data | (32'h1 << CH_CTRL_COMMIT));
    start = cycle;
    read_status(ch, status);
    if (status[CH_STATUS_COMMIT_PENDING]) pending_seen++;
    while (status[CH_STATUS_COMMIT_PENDING] && cycle - start < 4000) read_status(ch, status);
    if (status[CH_STATUS_COMMIT_PENDING])
      fail($sformatf("cycle %0d: COMMIT_PENDING still set %0d cycles after the commit", cycle, cycle - start));
  endtask

  // TRACK and every lock held, frames drained as they come
  task automatic watch(int ch, int cycles);
    logic [31:0] status;
    longint unsigned start = cycle;
    while (cycle - start < cycles) begin
      repeat (POLL) @(posedge clk);
      read_status(ch, status);
      if (int'(status[2:0]) != ST_TRACK || (status & LOCKS) != LOCKS) begin
        lock_faults++;
        if (lock_faults <= 5)
          fail($sformatf("cycle %0d: status 0x%04h, TRACK with code, carrier, symbol, node and frame lock expected",
                         cycle, status[13:0]));
      end
      ring_drain(ch, ch);
    end
  endtask

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] irq_seen;
    logic [31:0] count_before;
    logic [31:0] count_after;
    real error_hz;
    real frame_cycles;
    longint unsigned commits_start;
    int pulses;
    int matched_before;
    int missing_before;
    int gaps_before;
    int drops_before;
    int drops_after;
    int delivered;
    int counted;
    int wanted;
    int probe;

    if (gbm_selftest() != 0) fail("model self-test failed");
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, VCID, 23, 300);
    gbm_link_frames(link, FRAMES);
    frame_cycles = real'(gbm_link_symbol_count(link)) / FRAMES * SF * CYCLES_PER_CHIP;
    source[0] = make_source(link, 41, 3.0, 2500.0, 400.25, SF, 5);
    source_on[0] = 1'b1;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];
    mem.aw_stall = 10;
    mem.w_stall = 10;
    mem.b_stall = 10;
    mem.b_delay_max = 6;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, SF, FRAME_LEN, VCID);
    dma_start();
    channel_start(0);
    wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 5,000,000 cycles");
      check_probes();
      finish_test();
    end

    // frames flowing with every lock before the first rewrite
    collect(1, 3, 1500000);
    read_status(0, status);
    while ((status & LOCKS) != LOCKS && gbm_sb_matched(link) < FRAMES / 2) begin
      collect(1, gbm_sb_matched(link) + 1, 400000);
      read_status(0, status);
    end
    if ((status & LOCKS) != LOCKS) begin
      fail($sformatf("status 0x%04h before the rewrites, every lock expected", status[13:0]));
      check_probes();
      finish_test();
    end
    $display("cycle %0d: %0d frames delivered, status 0x%04h, %0.0f cycles a frame", cycle,
             gbm_sb_matched(link), status[13:0], frame_cycles);

    pulses = commit_cycle[0].size();
    matched_before = gbm_sb_matched(link);
    missing_before = gbm_sb_missing(link);
    gaps_before = gbm_sb_gaps(link);
    drop_count(0, drops_before);
    apb.read(ch_reg(0, REG_CH_CNT_FRAMES), count_before);
    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    if (probe < 0) fail("no code probe on channel 0");
    truth_on = 1'b1;

    // rewrites of unchanged words, about 300 symbols apart
    commits_start = cycle;
    for (int t = 0; t < COMMITS; t++) begin
      rewrite_commit(0);
      $display("cycle %0d: rewrite and commit %0d, %0d frames delivered", cycle, t, gbm_sb_matched(link));
      watch(0, COMMIT_GAP);
      check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
    end
    watch(0, int'(frame_cycles) + 20000);
    truth_on = 1'b0;

    // the frame run goes on without a gap
    apb.read(ch_reg(0, REG_CH_CNT_FRAMES), count_after);
    repeat (3000) @(posedge clk);
    ring_drain(0, 0);
    drop_count(0, drops_after);
    delivered = gbm_sb_matched(link) - matched_before;
    counted = int'(count_after - count_before);
    wanted = int'(real'(cycle - commits_start) / frame_cycles) - 1;
    $display("%0d frames delivered and %0d counted over %0d cycles of rewrites, %0d wanted", delivered, counted,
             cycle - commits_start, wanted);
    if (commit_cycle[0].size() != pulses)
      fail($sformatf("%0d reg_commit_apply pulses after %0d commits of unchanged words, none expected",
                     commit_cycle[0].size() - pulses, COMMITS));
    if (pending_seen == 0) fail("COMMIT_PENDING never seen set after a commit in TRACK");
    if (delivered < wanted) fail($sformatf("only %0d frames delivered, %0d wanted", delivered, wanted));
    if (counted < delivered - 1 || counted > delivered)
      fail($sformatf("CNT_FRAMES rose by %0d while %0d frames reached memory", counted, delivered));
    if (drops_after != drops_before)
      fail($sformatf("drop counters rose by %0d during the rewrites", drops_after - drops_before));
    if (gbm_sb_missing(link) != missing_before || gbm_sb_gaps(link) != gaps_before)
      fail($sformatf("%0d frames missing in %0d gaps during the rewrites", gbm_sb_missing(link) - missing_before,
                     gbm_sb_gaps(link) - gaps_before));
    if (gbm_sb_errors(link) != 0) fail($sformatf("%0d records never sent or repeated", gbm_sb_errors(link)));
    if (probe >= 0) check_truth(probe, longint'(COMMITS) * COMMIT_GAP);
    read_irq(irq_seen);
    if (irq_seen[IRQ_LOCK_LOSS]) fail("lock-loss interrupt during the rewrites");
    check_probes();
    finish_test();
  end
endmodule
