// Top level, small build: symbol sync locked on a wrong edge
`timescale 1ns / 1ps
`define GB_WATCHDOG 70000000
`define GB_MEM_SEED 7
module tb_top_symsync_wrong_edge_small;
  `include "gb_top_env.svh"
  import gb_resync_probe_pkg::*;

  localparam int SF = 12;
  localparam int FRAME_LEN = 16;
  localparam int ST_TRACK = 5;
  // a frame period of frame sync in symbols, 2 (8 L + 32)
  localparam int PERIOD_SYMBOLS = 2 * (8 * FRAME_LEN + 32);
  localparam longint PERIOD_CYCLES = longint'(PERIOD_SYMBOLS) * SF * 27;

  localparam logic [31:0] CTRL_RUN = (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_DELIVER_FAILED);

  // a lock at least this far off the edge counts as wrong
  int wrong_chips = 3;
  // A lock three or more chips off makes the loops lose lock within a few
  // frame periods, because they dump on the wrong boundaries, so the limit
  // is one or two periods. With two or three, all ten wrong locks of 400
  // restarts lost the loops first (218 to 947 symbols after the lock, with
  // 320 symbols a period). At this SNR frame sync can need more than two
  // periods from a true edge, so a true edge is sometimes dropped too, which
  // costs only time.
  int resync_a = 1;
  int resync_b = 2;
  // RESYNC after the recovery from the wrong edge, the reset value
  int resync_after = 8;
  int resync_wrong;
  int commits;
  longint unsigned apply_cycle;
  int matched_at_apply;
  int frames_wanted = 12;
  int resync;
  int restart_limit = 400;
  int restarts = 0;
  int wrong;
  int examined = -1;
  int first_resync;
  int matched_at_wrong;
  longint unsigned wrong_cycle;
  real chip_snr_db = -18.0;
  int seed = 31;
  bit scan = 1'b0;
  longint unsigned lock_limit = 12000000;
  longint unsigned hunt_limit = 40000000;
  longint unsigned frame_limit = 8000000;

  longint unsigned start_cycle;
  int good_records = 0;
  int failed_records = 0;
  longint unsigned first_frame_cycle = 0;
  longint unsigned unlocked_at_first = 0;
  int falls_at_first = 0;
  int resyncs_at_first = 0;
  int commits_at_first = 0;
  logic [31:0] count_resync;

  // A record of a frame that failed its checks carries the failed status and
  // a payload that cannot be matched, so only its framing is checked.
  function automatic void check_failed_record(logic [31:0] offset);
    logic [31:0] word0 = ring_word(RING_CH0, offset);
    int len = int'(word0[15:0]);
    int count;
    if (word0 !== 32'(gbm_rec_header(len, RING_CH0, ring_seq[RING_CH0])))
      fail($sformatf("failed record %0d: header 0x%08h", ring_records[RING_CH0], word0));
    count = gbm_bursts(int'(ring_base[RING_CH0]), int'(ring_size[RING_CH0]), int'(offset), gbm_rec_size(len));
    for (int b = 0; b < count; b++)
      if (next_ring_burst(RING_CH0) < 0) fail($sformatf("failed record %0d: burst %0d not seen", ring_records[RING_CH0], b));
    ring_seq[RING_CH0]++;
    ring_records[RING_CH0]++;
  endfunction

  task automatic drain();
    logic [31:0] wptr;
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr);
    while (ring_rptr[RING_CH0] != wptr) begin
      logic [31:0] offset = ring_rptr[RING_CH0];
      logic [31:0] status = ring_word(RING_CH0, offset + 4);
      int len = int'(ring_word(RING_CH0, offset) & 32'hFFFF);
      if (first_frame_cycle == 0) begin
        first_frame_cycle = cycle;
        unlocked_at_first = unlocked_cycles;
        falls_at_first = frame_lock_falls;
        resyncs_at_first = resync_cycle.size();
        commits_at_first = commit_cycle.size();
      end
      if (status[0] && status[1]) begin
        check_record(RING_CH0, offset, 0);
        good_records++;
      end else begin
        check_failed_record(offset);
        failed_records++;
      end
      if (len != FRAME_LEN) begin
        fail($sformatf("record of %0d bytes", len));
        ring_rptr[RING_CH0] = wptr;
        break;
      end
      ring_rptr[RING_CH0] = (offset + 32'(gbm_rec_size(len))) % ring_size[RING_CH0];
    end
    apb.write(ring_reg(RING_CH0, REG_RING_RPTR), ring_rptr[RING_CH0]);
  endtask

  function automatic logic [31:0] frame_word_of(int limit);
    return (REG_CH_FRAME_RST & ~32'h7FF & ~(32'hF << FRAME_RESYNC_LSB)) | 32'(FRAME_LEN) |
        (32'(limit) << FRAME_RESYNC_LSB);
  endfunction

  task automatic poll(output logic [31:0] status);
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    if (status[13:0] !== last_status[0][13:0]) begin
      $display("cycle %0d: channel 0 status 0x%04h, state %0d", cycle, status[13:0], status[2:0]);
      last_status[0] = status;
    end
    apb.read(ch_reg(0, REG_CH_CNT_RESYNC), count_resync);
  endtask

  initial begin
    int link;
    logic [31:0] status;
    int frames_sent;

    void'($value$plusargs("frames=%d", frames_wanted));
    void'($value$plusargs("restarts=%d", restart_limit));
    void'($value$plusargs("wrong=%d", wrong_chips));
    void'($value$plusargs("resync_a=%d", resync_a));
    void'($value$plusargs("resync_b=%d", resync_b));
    void'($value$plusargs("resync_after=%d", resync_after));
    resync = resync_a;
    void'($value$plusargs("snr=%f", chip_snr_db));
    void'($value$plusargs("stim_seed=%d", seed));
    void'($value$plusargs("scan=%d", scan));
    // enough frames that the stimulus never starts its sequence again in the run
    frames_sent = frames_wanted + 400;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, seed, 300);
    gbm_link_frames(link, frames_sent);
    source[0] = make_source(link, seed, chip_snr_db, -3100.0, 612.6, SF, 5);
    source_on[0] = 1'b1;
    stim = source[0];
    gb_resync_probe_pkg::sf = SF;

    hard_reset();
    start_cycle = cycle;
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0800, link);
    // SYM_PASSES 0, because the test restarts the search until it ends on a
    // wrong edge, and at the reset value that is 20 times rarer
    channel_config(0, SF, FRAME_LEN, 5, 0);
    apb.write(ch_reg(0, REG_CH_FRAME), frame_word_of(resync));
    dma_start();
    apb.write(ch_reg(0, REG_CH_CTRL), CTRL_RUN | (32'h1 << CH_CTRL_COMMIT));

    // first symbol lock and its edge
    do begin
      repeat (5000) @(posedge clk);
      poll(status);
      drain();
    end while (lock_error.size() == 0 && cycle - start_cycle < lock_limit);
    if (lock_error.size() == 0) begin
      fail($sformatf("no symbol lock within %0d cycles of the reset", lock_limit));
      finish_test();
    end
    if (scan) begin
      $display("EDGE stim_seed %0d error %0d lock %0d", seed, lock_error[0], lock_cycle[0] - start_cycle);
      finish_test();
    end

    // A lock far off the edge is the case when the loops keep TRACK on it
    // and frame sync never locks; a wrong lock that still decodes or that
    // loses the loops is left, and the sync chain is restarted in TRACK with
    // a commit that moves RESYNC between two values, so every search meets
    // other noise.
    wrong = -1;
    while (wrong < 0 && restarts < restart_limit && cycle - start_cycle < hunt_limit) begin
      int locks;
      while (int'(status[2:0]) != ST_TRACK && cycle - start_cycle < hunt_limit) begin
        repeat (5000) @(posedge clk);
        poll(status);
        drain();
      end
      if (lock_error.size() == lock_cycle.size() && lock_error.size() - 1 > examined &&
          (lock_error[$] >= wrong_chips || lock_error[$] <= -wrong_chips)) begin
        int resyncs;
        int frame_locks;
        longint unsigned since;
        resyncs = resync_cycle.size();
        frame_locks = frame_lock_rise.size();
        since = cycle;
        examined = lock_error.size() - 1;
        do begin
          repeat (2000) @(posedge clk);
          poll(status);
          drain();
        end while (resync_cycle.size() == resyncs && frame_lock_rise.size() == frame_locks &&
                   int'(status[2:0]) == ST_TRACK && cycle - since < longint'(resync + 1) * PERIOD_CYCLES);
        if (resync_cycle.size() > resyncs) begin
          wrong = lock_error.size() - 1;
          break;
        end
        $display("cycle %0d: the lock %0d chips off ends without a recovery: %s", cycle, lock_error[$],
                 frame_lock_rise.size() > frame_locks ? "frame sync locked" :
                 int'(status[2:0]) != ST_TRACK ? "the channel left TRACK" : "time-out");
        if (int'(status[2:0]) != ST_TRACK) continue;
      end
      locks = lock_error.size();
      resync = resync == resync_a ? resync_b : resync_a;
      apb.write(ch_reg(0, REG_CH_FRAME), frame_word_of(resync));
      apb.write(ch_reg(0, REG_CH_CTRL), CTRL_RUN | (32'h1 << CH_CTRL_COMMIT));
      restarts++;
      do begin
        repeat (2000) @(posedge clk);
        poll(status);
        drain();
      end while (lock_error.size() == locks && cycle - start_cycle < hunt_limit);
    end
    if (wrong < 0) begin
      fail($sformatf("no recovery from a symbol lock %0d or more chips off in %0d restarts", wrong_chips, restarts));
      finish_test();
    end
    wrong_cycle = lock_cycle[wrong];
    matched_at_wrong = gbm_sb_matched(link);
    resync_wrong = resync;
    $display("lock %0d (after %0d restarts) is %0d chips off, RESYNC %0d", wrong, restarts, lock_error[wrong],
             resync);

    // RESYNC back to the reset value
    // A true edge can need more than two or three periods to frame lock at
    // this SNR, so the short limit would keep dropping true edges. The
    // commit changes CH_FRAME and restarts the sync chain once more.
    commits = commit_cycle.size();
    apb.write(ch_reg(0, REG_CH_FRAME), frame_word_of(resync_after));
    apb.write(ch_reg(0, REG_CH_CTRL), CTRL_RUN | (32'h1 << CH_CTRL_COMMIT));
    do begin
      repeat (2000) @(posedge clk);
      poll(status);
      drain();
    end while (commit_cycle.size() == commits && cycle - wrong_cycle < frame_limit);
    if (commit_cycle.size() == commits) begin
      fail($sformatf("the commit of RESYNC %0d gave no restart", resync_after));
      finish_test();
    end
    apply_cycle = commit_cycle[commits];
    matched_at_apply = gbm_sb_matched(link);
    $display("cycle %0d: RESYNC %0d applied", apply_cycle, resync_after);

    // frames
    do begin
      repeat (20000) @(posedge clk);
      poll(status);
      drain();
    end while (gbm_sb_matched(link) < matched_at_apply + frames_wanted && cycle - apply_cycle < frame_limit);
    repeat (20000) @(posedge clk);
    poll(status);
    drain();

    // the wrong lock is given up after RESYNC frame periods without frame lock
    first_resync = -1;
    foreach (resync_cycle[i])
      if (first_resync < 0 && resync_cycle[i] > wrong_cycle) first_resync = i;
    if (first_resync < 0) fail("symbol sync never searched again after the wrong lock");
    else begin
      if (resync_cycle[first_resync] > apply_cycle) fail("the commit came before the recovery from the wrong edge");
      for (int i = first_resync; i < resync_cycle.size(); i++) begin
        int limit;
        limit = resync_cycle[i] > apply_cycle ? resync_after : resync_wrong;
        if (resync_limit[i] != limit)
          fail($sformatf("search again in cycle %0d with RESYNC %0d, %0d committed", resync_cycle[i],
                         resync_limit[i], limit));
        if (resync_symbols[i] != longint'(limit) * PERIOD_SYMBOLS)
          fail($sformatf("search again after %0d symbols in TRACK without frame lock, RESYNC %0d periods of %0d",
                         resync_symbols[i], limit, PERIOD_SYMBOLS));
      end
      foreach (frame_lock_rise[i])
        if (frame_lock_rise[i] > wrong_cycle && frame_lock_rise[i] < resync_cycle[first_resync])
          fail($sformatf("frame sync locked in cycle %0d while symbol sync held the wrong edge", frame_lock_rise[i]));
      if (gbm_sb_matched(link) < matched_at_apply + frames_wanted)
        fail($sformatf("%0d of %0d frames delivered after the recovery", gbm_sb_matched(link) - matched_at_apply,
                       frames_wanted));
    end
    if (first_resync != 0) fail($sformatf("%0d sym_resync pulses before the wrong lock", first_resync));
    if (count_resync != 32'(resync_cycle.size()))
      fail($sformatf("CNT_RESYNC %0d, %0d sym_resync pulses", count_resync, resync_cycle.size()));
    if (lock_error[$] != 0) fail("the last symbol lock is not on the true edge");
    // Frame sync delivers frames in VERIFY as well as in LOCK, so the run of
    // delivered frames can start before frame lock. A frame sent while frame
    // sync is out of LOCK after that, in a recovery, a restart by a commit or
    // a failed verification, may never be seen, and no drop counter explains it.
    begin
      int drops;
      int allowed;
      drop_count(0, drops);
      allowed = int'((unlocked_cycles - unlocked_at_first) / longint'(PERIOD_CYCLES)) +
          2 * (frame_lock_falls - falls_at_first + resync_cycle.size() - resyncs_at_first +
               commit_cycle.size() - commits_at_first);
      if (gbm_sb_errors(link) != 0) fail($sformatf("%0d records never sent or repeated", gbm_sb_errors(link)));
      if (gbm_sb_missing(link) > drops + allowed)
        fail($sformatf("%0d frames missing inside the run, drop counters say %0d and frame sync was out of lock for %0d",
                       gbm_sb_missing(link), drops, allowed));
      $display("frames missing inside the run %0d, drop counters %0d, frames sent while frame sync was out of lock %0d",
               gbm_sb_missing(link), drops, allowed);
    end
    if (model_checked == 0) fail("symbol sync probe never ran");
    if (model_errors != 0) fail($sformatf("symbol sync probe: %0d mismatches with the model", model_errors));

    for (int i = 0; i < lock_error.size(); i++)
      $display("symbol lock %0d at cycle %0d, %0d chips off", i, lock_cycle[i], lock_error[i]);
    for (int i = 0; i < resync_cycle.size(); i++)
      $display("search again at cycle %0d after %0d symbols", resync_cycle[i], resync_symbols[i]);
    $display("frames matched %0d at the wrong lock, %0d at the commit of RESYNC %0d", matched_at_wrong,
             matched_at_apply, resync_after);
    $display("CNT_RESYNC %0d, records %0d (good %0d, failed %0d), frames matched %0d, first frame at cycle %0d",
             count_resync, ring_records[RING_CH0], good_records, failed_records, gbm_sb_matched(link),
             first_frame_cycle);
    finish_test();
  end
endmodule
