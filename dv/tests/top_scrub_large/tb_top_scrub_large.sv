// Top level, large build: software rewrites every RW register with its own value while frames and records flow
`timescale 1ns / 1ps
`define GB_WATCHDOG 11000000
`define GB_MEM_SEED 23
module tb_top_scrub_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"

  localparam int FRAMES = 90;
  localparam int SCRUBS = 7;
  localparam int SCRUB_GAP = 130000;
  localparam int POLL = 5000;
  localparam int PERIOD = 40960;
  localparam int MEAS_RING_RECORDS = 12;
  localparam int COMMIT_BOUND = 4000;
  localparam int TX_COMMIT_BOUND = 200000;
  localparam real CYCLES_PER_CHIP = 81.92 / 3.069;
  localparam logic [31:0] CH1_INIT = 32'h03FF_0155;
  localparam logic [31:0] LOCKS = (32'h1 << CH_STATUS_CODE_LOCK) | (32'h1 << CH_STATUS_CARR_LOCK) |
      (32'h1 << CH_STATUS_SYM_LOCK) | (32'h1 << CH_STATUS_FRAME_LOCK) | (32'h1 << CH_STATUS_NODE_LOCK);
  localparam logic [31:0] IRQ_ALLOWED = (32'h1 << IRQ_FRAME) | (32'h1 << (IRQ_CH_STRIDE + IRQ_FRAME)) |
      (32'h1 << IRQ_MEAS);

  int sf[2] = '{16, 24};
  int frame_len[2] = '{16, 12};
  int vcid[2] = '{1, 2};

  localparam logic [11:0] global_words[6] = '{
      REG_IF_FCW, REG_CODE_FCW, REG_IRQ_ENABLE, REG_DMA_CTRL, REG_MEAS_CTRL, REG_MEAS_PERIOD
  };
  localparam logic [7:0] channel_words[20] = '{
      REG_CH_CTRL, REG_CH_SF, REG_CH_SRCH, REG_CH_THETA, REG_CH_SRCH_CODE, REG_CH_CODE_TAPS, REG_CH_CODE_INIT,
      REG_CH_FLL, REG_CH_LOOP0, REG_CH_LOOP1, REG_CH_LOOP2, REG_CH_AGC, REG_CH_TRK, REG_CH_LIMITS, REG_CH_FRAME,
      REG_CH_AOS, REG_CH_DOP_CENTRE, REG_CH_WEAK0, REG_CH_WEAK1, REG_CH_WEAK2
  };
  localparam logic [11:0] tx_words[6] = '{
      REG_TX_CTRL, REG_TX_SF, REG_TX_FRAME, REG_TX_CODE_TAPS, REG_TX_CODE_INIT, REG_TX_AMP
  };

  int link[2];
  int lock_faults = 0;
  int pending_seen = 0;
  int ring_inits = 0;
  longint tx_commit_at = -1;

  function automatic chandle link_source(int id, int seed, real doppler_hz, real code_phase, int rate, int m0,
                                         logic [31:0] init);
    chandle h;
    h = gb_stim_new(seed, 3.0, doppler_hz, 0.0, 0.25, code_phase, rate, m0, REG_CH_CODE_TAPS_RST, init);
    gb_stim_push_symbol(h, 1);
    for (int i = 0; i < gbm_link_symbol_count(id); i++) gb_stim_push_symbol(h, gbm_link_symbol(id, i));
    return h;
  endfunction

  task automatic rewrite(logic [11:0] addr);
    logic [31:0] data;
    apb.read(addr, data);
    apb.write(addr, data);
  endtask

  // every ring and channel drained, the return-link commit watched
  task automatic service();
    logic [31:0] data;
    for (int c = 0; c < NCH; c++) ring_drain(c, c);
    meas_drain();
    if (tx_commit_at >= 0) begin
      apb.read(REG_TX_STATUS, data);
      if (!data[TX_STATUS_COMMIT_PENDING]) tx_commit_at = -1;
      else if (cycle - tx_commit_at > TX_COMMIT_BOUND) begin
        fail($sformatf("cycle %0d: TX_STATUS.COMMIT_PENDING still set %0d cycles after the commit", cycle,
                       cycle - tx_commit_at));
        tx_commit_at = -1;
      end
    end
  endtask

  // TRACK and every lock held on both channels
  task automatic watch(longint unsigned cycles);
    logic [31:0] status;
    longint unsigned start = cycle;
    while (cycle - start < cycles) begin
      repeat (POLL) @(posedge clk);
      for (int c = 0; c < NCH; c++) begin
        read_status(c, status);
        if (int'(status[2:0]) != ST_TRACK || (status & LOCKS) != LOCKS) begin
          lock_faults++;
          if (lock_faults <= 6) fail($sformatf("cycle %0d: channel %0d status 0x%04h, every lock expected", cycle, c,
                                               status[13:0]));
        end
      end
      service();
    end
  endtask

  task automatic wait_commit(int ch);
    logic [31:0] status;
    longint unsigned start = cycle;
    read_status(ch, status);
    if (status[CH_STATUS_COMMIT_PENDING]) pending_seen++;
    while (status[CH_STATUS_COMMIT_PENDING] && cycle - start < COMMIT_BOUND) read_status(ch, status);
    if (status[CH_STATUS_COMMIT_PENDING])
      fail($sformatf("cycle %0d: channel %0d COMMIT_PENDING still set %0d cycles after the commit", cycle, ch,
                     cycle - start));
  endtask

  // one pass over the whole block, as the repair software does it
  task automatic scrub();
    logic [31:0] data;
    logic [31:0] wptr_before;
    logic [31:0] wptr_after;

    foreach (global_words[i]) rewrite(global_words[i]);

    // ring words, drained first so that a moved write pointer shows
    for (int r = 0; r < RING_COUNT; r++) begin
      if (r == RING_MEAS) meas_drain();
      else ring_drain(r, r);
      apb.read(ring_reg(r, REG_RING_WPTR), wptr_before);
      rewrite(ring_reg(r, REG_RING_BASE));
      rewrite(ring_reg(r, REG_RING_SIZE));
      rewrite(ring_reg(r, REG_RING_RPTR));
      apb.read(ring_reg(r, REG_RING_WPTR), wptr_after);
      if (wptr_after == 0 && wptr_before != 0) begin
        ring_inits++;
        fail($sformatf("cycle %0d: ring %0d write pointer went from 0x%0h to 0 across a rewrite of its own words",
                       cycle, r, wptr_before));
      end
    end

    for (int c = 0; c < NCH; c++) begin
      foreach (channel_words[i]) rewrite(ch_reg(c, channel_words[i]));
      apb.read(ch_reg(c, REG_CH_CTRL), data);
      apb.write(ch_reg(c, REG_CH_CTRL), data | (32'h1 << CH_CTRL_COMMIT));
    end
    for (int c = 0; c < NCH; c++) wait_commit(c);

    foreach (tx_words[i]) rewrite(tx_words[i]);
    apb.read(REG_TX_CTRL, data);
    if (data[TX_CTRL_ENABLE]) begin
      apb.write(REG_TX_CTRL, data | (32'h1 << TX_CTRL_COMMIT));
      if (tx_commit_at < 0) tx_commit_at = longint'(cycle);
    end
  endtask

  initial begin
    logic [31:0] status[2];
    logic [31:0] data;
    logic [31:0] count_before[2];
    logic [31:0] count_after[2];
    logic [31:0] ring_drops_before[3];
    logic [31:0] tx_idle_before;
    int matched_before[2];
    int missing_before[2];
    int gaps_before[2];
    int drops_before[2];
    int drops_after[2];
    int pulses_before[gb_trk_probe_pkg::PROBES];
    int records_before;
    int errors_before;
    real frame_cycles[2];
    longint unsigned start;
    longint unsigned span;
    bit ready;

    // links and sources, channel 1 on its own G1 state
    for (int c = 0; c < NCH; c++) begin
      link[c] = gbm_link_new(frame_len[c], TEST_TFVN, TEST_SCID, vcid[c], 61 + c, 200 * c);
      gbm_link_frames(link[c], FRAMES);
      frame_cycles[c] = real'(gbm_link_symbol_count(link[c])) / FRAMES * sf[c] * CYCLES_PER_CHIP;
    end
    source[0] = link_source(link[0], 71, 2600.0, 12.0, sf[0], 3, REG_CH_CODE_INIT_RST);
    source[1] = link_source(link[1], 72, -3900.0, 700.5, sf[1], 11, CH1_INIT);
    chan_dop_hz[0] = 2600.0;
    chan_dop_hz[1] = -3900.0;
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;
    mem.b_stall = 20;
    mem.b_delay_max = 10;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0200, link[0]);
    ring_setup(RING_CH1, 32'h8000_1F00, 32'h0000_0180, link[1]);
    meas_ring_setup(32'h8000_4000, 32'(MEAS_RING_RECORDS * MEAS_RECORD_BYTES));
    apb.write(ch_reg(1, REG_CH_CODE_INIT), CH1_INIT);
    for (int c = 0; c < NCH; c++) channel_config(c, sf[c], frame_len[c], vcid[c]);
    apb.write(REG_IRQ_ENABLE, 32'h00FF_FFFF);
    apb.write(REG_MEAS_PERIOD, 32'(PERIOD));
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    meas_period_expected = PERIOD;

    // a short idle frame on the return link, so its commit is taken often
    apb.write(REG_TX_SF, 32'd12);
    apb.write(REG_TX_FRAME, 32'd8);
    apb.write(REG_TX_CTRL, (32'h1 << TX_CTRL_ENABLE) | (32'h1 << TX_CTRL_COMMIT));
    dma_start();
    for (int c = 0; c < NCH; c++) channel_start(c);

    // both channels in TRACK with every lock and frames coming
    start = cycle;
    do begin
      repeat (20000) @(posedge clk);
      service();
      ready = 1'b1;
      for (int c = 0; c < NCH; c++) begin
        read_status(c, status[c]);
        if (status[c][13:0] !== last_status[c][13:0]) begin
          $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, c, status[c][13:0], status[c][2:0]);
          last_status[c] = status[c];
        end
        if (int'(status[c][2:0]) != ST_TRACK || (status[c] & LOCKS) != LOCKS || gbm_sb_matched(link[c]) < 2)
          ready = 1'b0;
      end
    end while (!ready && cycle - start < 7500000);
    if (!ready) begin
      fail("both channels did not reach TRACK with every lock and two frames each");
      finish_test();
    end
    for (int c = 0; c < NCH; c++)
      $display("channel %0d: %0d frames delivered, %0.0f cycles a frame", c, gbm_sb_matched(link[c]),
               frame_cycles[c]);

    // state before the rewrites
    watch(POLL);
    apb.write(REG_IRQ_STATUS, 32'h00FF_FFFF);
    for (int c = 0; c < NCH; c++) begin
      matched_before[c] = gbm_sb_matched(link[c]);
      missing_before[c] = gbm_sb_missing(link[c]);
      gaps_before[c] = gbm_sb_gaps(link[c]);
      drop_count(c, drops_before[c]);
      apb.read(ch_reg(c, REG_CH_CNT_FRAMES), count_before[c]);
    end
    for (int r = 0; r < RING_COUNT; r++) apb.read(REG_RING_DROP0 + 12'(4 * r), ring_drops_before[r]);
    apb.read(REG_TX_CNT_IDLE, tx_idle_before);
    for (int p = 0; p < gb_trk_probe_pkg::PROBES; p++) pulses_before[p] = commit_cycle[p].size();
    records_before = meas_records_checked;
    errors_before = meas_record_errors;

    // the rewrites, a few hundred symbols apart
    start = cycle;
    for (int t = 0; t < SCRUBS; t++) begin
      scrub();
      $display("cycle %0d: rewrite %0d done, %0d and %0d frames, %0d records", cycle, t, gbm_sb_matched(link[0]),
               gbm_sb_matched(link[1]), meas_records_checked);
      watch(SCRUB_GAP);
    end
    watch(longint'(frame_cycles[1]) + 20000);
    span = cycle - start;

    // frames: none lost, none repeated, counters in step
    for (int c = 0; c < NCH; c++) begin
      int delivered;
      int counted;
      int wanted;
      apb.read(ch_reg(c, REG_CH_CNT_FRAMES), count_after[c]);
      repeat (3000) @(posedge clk);
      ring_drain(c, c);
      drop_count(c, drops_after[c]);
      delivered = gbm_sb_matched(link[c]) - matched_before[c];
      counted = int'(count_after[c] - count_before[c]);
      wanted = int'(real'(span) / frame_cycles[c]) - 1;
      $display("channel %0d: %0d frames delivered and %0d counted over %0d cycles, %0d wanted", c, delivered, counted,
               span, wanted);
      if (delivered < wanted) fail($sformatf("channel %0d: only %0d frames delivered, %0d wanted", c, delivered,
                                              wanted));
      if (counted < delivered - 1 || counted > delivered)
        fail($sformatf("channel %0d: CNT_FRAMES rose by %0d while %0d frames reached memory", c, counted,
                       delivered));
      if (drops_after[c] != drops_before[c])
        fail($sformatf("channel %0d: drop counters rose by %0d", c, drops_after[c] - drops_before[c]));
      if (gbm_sb_missing(link[c]) != missing_before[c] || gbm_sb_gaps(link[c]) != gaps_before[c])
        fail($sformatf("channel %0d: %0d frames missing in %0d gaps during the rewrites", c,
                       gbm_sb_missing(link[c]) - missing_before[c], gbm_sb_gaps(link[c]) - gaps_before[c]));
      if (gbm_sb_errors(link[c]) != 0)
        fail($sformatf("channel %0d: %0d records never sent or repeated", c, gbm_sb_errors(link[c])));
    end

    // measurement records: continuous, none dropped
    meas_drain();
    $display("%0d measurement records during the rewrites, %0d wanted", meas_records_checked - records_before,
             int'(span / PERIOD) - 1);
    if (meas_records_checked - records_before < int'(span / PERIOD) - 1)
      fail($sformatf("only %0d measurement records in %0d cycles", meas_records_checked - records_before, span));
    if (meas_record_errors != errors_before)
      fail($sformatf("%0d measurement record errors during the rewrites", meas_record_errors - errors_before));
    apb.read(REG_MEAS_DROP_CNT, data);
    if (data != 0) fail($sformatf("MEAS_DROP_CNT %0d", data));
    for (int r = 0; r < RING_COUNT; r++) begin
      apb.read(REG_RING_DROP0 + 12'(4 * r), data);
      if (data != ring_drops_before[r])
        fail($sformatf("RING_DROP of ring %0d rose from %0d to %0d", r, ring_drops_before[r], data));
    end

    // no restart of symbol, node or frame sync, and nothing else raised
    for (int p = 0; p < sym_probes; p++)
      if (commit_cycle[p].size() != pulses_before[p])
        fail($sformatf("symbol probe %0d: %0d reg_commit_apply pulses after commits of unchanged words", p,
                       commit_cycle[p].size() - pulses_before[p]));
    if (pending_seen == 0) fail("COMMIT_PENDING never seen set after a commit in TRACK");
    apb.read(REG_TX_CNT_IDLE, data);
    if (data == tx_idle_before) fail("no idle frame sent on the return link during the rewrites");
    if (tx_commit_at >= 0) fail("return-link commit still pending at the end");
    read_irq(data);
    if ((data & ~IRQ_ALLOWED) != 0) fail($sformatf("IRQ_STATUS 0x%06h, only FRAME and MEAS expected", data));
    if ((data & IRQ_ALLOWED) != IRQ_ALLOWED) fail($sformatf("IRQ_STATUS 0x%06h, FRAME and MEAS missing", data));
    apb.read(REG_SEU_PARITY, data);
    if (data != 0) fail($sformatf("SEU_PARITY 0x%08h", data));
    apb.read(REG_DMA_STATUS, data);
    if (data[DMA_STATUS_HALT_LSB+:3] != 0) fail($sformatf("DMA_STATUS 0x%08h, a ring halted", data));
    if (ring_inits != 0) fail($sformatf("%0d ring initializations by rewrites of unchanged words", ring_inits));

    meas_report();
    check_probes();
    finish_test();
  end
endmodule
