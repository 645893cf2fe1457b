// Top level, large build: channel 1 acquired by the weak search, tracked and delivering frames
`timescale 1ns / 1ps
`define GB_WATCHDOG 2000000000
`define GB_MEM_SEED 7
module tb_top_weak_track_large;
  `include "gb_top_env.svh"
  `include "gb_read_all.svh"
  import gb_weak_tb_pkg::*;

  localparam int ST_WEAK_SEARCH = 3;
  localparam int ST_PULL_IN = 4;
  localparam int ST_TRACK = 5;
  localparam int FRAME1 = 8;
  localparam real CHIP_CYCLES = 81.92 / 3.069;
  localparam real HZ_PER_LSB = 81.92e6 / 4294967296.0;
  // the window of pair 0 begins about 14.3 chips after the visit start
  localparam real PAIR0_CHIPS = 14.3;

  // Settings for weak signals from the tracking specification. Only SPACING
  // and DLL_GAIN differ between the spacings of 13 and 26.
  logic [31:0] trk_word = 32'h02AA_000D;
  logic [31:0] loop0_word = 32'h306C_0020;
  logic [31:0] loop1_word = 32'h6844_0580;
  logic [31:0] loop2_word = 32'h3366_5B6C;
  logic [31:0] limits_word = 32'h1010_4080;

  int sf1 = 2046;
  real snr1 = -40.0;
  real doppler1 = -3400.0;
  real block_target = 7.75;
  int spacing1 = -1;
  int weak_bits = 32;
  int weak_alpha = 16'h0800;
  int frames1 = 1;
  int stim_seed = 61;
  int acc_check = 1;
  longint unsigned search_limit = 12000000;
  longint unsigned track_limit = 0;
  longint unsigned frame_limit = 0;
  longint unsigned watchdog = 0;
  int link1;

  // a random Doppler and code position for each stimulus seed, with +random_place
  int random_place = 0;

  initial begin
    longint unsigned limit;
    #1;
    void'($value$plusargs("watchdog=%d", limit));
    wait (watchdog != 0);
    if (limit == 0) limit = watchdog;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", limit);
  end

  // The received code is placed at the first visit of each search, so that
  // pair 0 falls at block_target chips into the searched block.
  int visits_seen = 0;

  always @(posedge clk) begin
    if (mon_visit_count[1] != visits_seen) begin
      visits_seen = mon_visit_count[1];
      if (mon_visit_index[1] == 0) begin
        automatic real chips_since = real'(cycle - mon_visit_t0[1]) / CHIP_CYCLES;
        automatic real phase = 16.0 * real'(mon_visit_block[1]) + block_target - PAIR0_CHIPS + chips_since;
        phase = phase - 1023.0 * $floor(phase / 1023.0);
        source[1] = gb_stim_new(stim_seed * 16 + visits_seen, snr1, doppler1, 0.0, 0.25, phase, sf1, 100,
                                REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
        gb_stim_push_symbol(source[1], 1);
        for (int i = 0; i < gbm_link_symbol_count(link1); i++) gb_stim_push_symbol(source[1], gbm_link_symbol(link1, i));
        $display("cycle %0d: visit in block %0d, received code moved to chip %0.3f", cycle, mon_visit_block[1], phase);
      end
    end
  end

  task automatic read_status(output logic [31:0] status);
    apb.read(ch_reg(1, REG_CH_STATUS), status);
    if (status[13:0] !== last_status[1][13:0]) begin
      $display("cycle %0d: channel 1 status 0x%04h, state %0d", cycle, status[13:0], status[2:0]);
      last_status[1] = status;
    end
  endtask

  function automatic real wrap_chips(real x);
    x = x - 1023.0 * $floor(x / 1023.0);
    if (x > 511.5) x -= 1023.0;
    return x;
  endfunction

  // code error of the prompt NCO against the stimulus, in chips
  task automatic code_error(output real error);
    logic [31:0] phase;
    real truth = gb_stim_true_code_phase(source[1]);
    apb.read(ch_reg(1, REG_CH_CODE_PHASE), phase);
    error = wrap_chips(real'(phase[9:0]) + real'(phase[23:16]) / 256.0 - truth);
  endtask

  // The Doppler word holds the alias, which is minus the RF Doppler.
  task automatic doppler_error(output real error_hz);
    logic [31:0] word;
    apb.read(ch_reg(1, REG_CH_DOPPLER), word);
    error_hz = -real'($signed(word)) * HZ_PER_LSB - gb_stim_true_doppler(source[1]);
  endtask

  initial begin
    logic [31:0] status;
    logic [31:0] data;
    longint unsigned start;
    longint unsigned pull_in_cycle;
    longint unsigned track_cycle;
    longint unsigned end_cycle;
    int state;
    int losses;
    int searches;
    bit tracked;
    bit pulled_in;
    real handoff_chips;
    real handoff_hz;
    real final_chips;
    real final_hz;
    real bin_hz;
    int step;
    int delivered;
    string outcome;

    pull_in_cycle = 0;
    track_cycle = 0;
    end_cycle = 0;
    losses = 0;
    searches = 0;
    tracked = 1'b0;
    pulled_in = 1'b0;
    handoff_chips = 0.0;
    handoff_hz = 0.0;
    final_chips = 0.0;
    final_hz = 0.0;
    void'($value$plusargs("sf=%d", sf1));
    void'($value$plusargs("snr=%f", snr1));
    void'($value$plusargs("random_place=%d", random_place));
    void'($value$plusargs("stim_seed=%d", stim_seed));
    if (random_place != 0) begin
      // a Doppler within six bins of the centre and any code offset in the block
      process::self().srandom(stim_seed);
      doppler1 = (real'($urandom_range(12000)) / 1000.0 - 6.0) * 3.069e6 / real'(sf1);
      block_target = 4.0 + real'($urandom_range(7999)) / 1000.0;
    end
    void'($value$plusargs("doppler=%f", doppler1));
    void'($value$plusargs("block_target=%f", block_target));
    void'($value$plusargs("spacing=%d", spacing1));
    void'($value$plusargs("bits=%d", weak_bits));
    void'($value$plusargs("alpha=%d", weak_alpha));
    void'($value$plusargs("frames=%d", frames1));
    void'($value$plusargs("acc_check=%d", acc_check));
    void'($value$plusargs("trk=%h", trk_word));
    void'($value$plusargs("loop0=%h", loop0_word));
    void'($value$plusargs("loop1=%h", loop1_word));
    void'($value$plusargs("loop2=%h", loop2_word));
    void'($value$plusargs("limits=%h", limits_word));
    if (spacing1 >= 0) trk_word = (trk_word & ~32'h1F) | 32'(spacing1);
    spacing1 = int'(trk_word[4:0]);
    if (!$test$plusargs("loop0=")) loop0_word = spacing1 == 26 ? 32'h306C_0040 : 32'h306C_0020;

    // Symbol sync at SYM_PASSES 0 takes 256 symbols at SF 2,046 and 320 at
    // SF 30,690, and a frame period is 192 symbols of 8-byte frames. Node
    // sync, the ASM polarity and frame lock took 640 symbols at -35 dB.
    frame_limit = longint'(real'(320 + 192 * (4 + frames1)) * real'(sf1) * CHIP_CYCLES);
    void'($value$plusargs("search_limit=%d", search_limit));
    void'($value$plusargs("track_limit=%d", track_limit));
    // TRACK must come before LIMIT_PULL_IN sends the channel back to the search
    if (track_limit == 0)
      track_limit = (limits_word[7:0] == 8'd0 ? 256 : longint'(limits_word[7:0])) * 1048576 + 2000000;
    void'($value$plusargs("frame_limit=%d", frame_limit));
    watchdog = search_limit + track_limit + frame_limit + 4000000;

    step = int'($floor(128.0 * real'(REG_CODE_FCW_RST) / real'(sf1) + 0.5));
    bin_hz = real'(step) / 128.0 * HZ_PER_LSB;
    acc_check_on = acc_check != 0;
    mon_quiet = 1'b1;
    $display("SF %0d, %0.1f dB chip SNR, Doppler %0.1f Hz, code %0.3f chips into the block, spacing %0d, Q %0d, stimulus seed %0d",
             sf1, snr1, doppler1, block_target, spacing1, weak_bits, stim_seed);
    $display("CH_TRK 0x%08h, CH_LOOP0 0x%08h, CH_LOOP1 0x%08h, CH_LOOP2 0x%08h, CH_LIMITS 0x%08h, STEP %0d (bin %0.1f Hz)",
             trk_word, loop0_word, loop1_word, loop2_word, limits_word, step, bin_hz);

    link1 = gbm_link_new(FRAME1, TEST_TFVN, TEST_SCID, 2, 33, 700);
    gbm_link_frames(link1, 24);
    source[1] = gb_stim_new(stim_seed * 16, snr1, doppler1, 0.0, 0.25, 400.0, sf1, 100, REG_CH_CODE_TAPS_RST,
                            REG_CH_CODE_INIT_RST);
    source_on[1] = 1'b1;

    hard_reset();
    apb.read(REG_BUILD, data);
    if (data[BUILD_WEAK_EN] !== 1'b1) fail($sformatf("BUILD 0x%08h without the weak search", data));
    ring_setup(RING_CH1, 32'h8000_2000, 32'h0000_0200, link1);

    // One FLL update, then the weak search at one block and sub-band. At
    // SYM_PASSES 0 the final level of symbol sync counts 64 symbols.
    channel_config(1, sf1, FRAME1, 2, 0);
    apb.write(ch_reg(1, REG_CH_FRAME), (REG_CH_FRAME_RST & ~32'h0300_07FF) | 32'(FRAME1) |
              (32'd2 << FRAME_NODE_WINDOW_LSB));
    apb.write(ch_reg(1, REG_CH_FLL), (REG_CH_FLL_RST & 32'h00FF_0FFF) | (32'd1 << FLL_UPDATE_LIMIT_LSB) |
              (32'd1 << FLL_LOCK_COUNT_LSB));
    apb.write(ch_reg(1, REG_CH_TRK), trk_word);
    apb.write(ch_reg(1, REG_CH_LIMITS), limits_word);
    apb.write(ch_reg(1, REG_CH_LOOP0), loop0_word);
    apb.write(ch_reg(1, REG_CH_LOOP1), loop1_word);
    apb.write(ch_reg(1, REG_CH_LOOP2), loop2_word);
    apb.write(ch_reg(1, REG_CH_WEAK0), 32'd128 | (32'(weak_bits) << WEAK0_BITS_LSB) |
              (32'(weak_alpha) << WEAK0_ALPHA_LSB));
    apb.write(ch_reg(1, REG_CH_WEAK1), 32'd1 | (32'd20 << WEAK1_BLOCK_START_LSB) | (32'd0 << WEAK1_SUBBANDS_LSB) |
              (32'd1 << WEAK1_VERIFY_LSB));
    apb.write(ch_reg(1, REG_CH_WEAK2), 32'(step));
    dma_start();
    apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT) |
              (32'(ACQ_SEL_WEAK) << CH_CTRL_ACQ_SEL_LSB) | (32'h1 << CH_CTRL_WEAK_FALLBACK));

    // weak search to PULL_IN
    start = cycle;
    do begin
      repeat (5000) @(posedge clk);
      read_status(status);
    end while (int'(status[2:0]) != ST_PULL_IN && cycle - start < search_limit);
    if (int'(status[2:0]) != ST_PULL_IN) begin
      fail($sformatf("no handoff to PULL_IN within %0d cycles", search_limit));
    end else begin
      pulled_in = 1'b1;
      pull_in_cycle = cycle;
      // the handoff slew takes effect 352 cycles after the entry
      repeat (400) @(posedge clk);
      searches = int'(mon_searches);
      code_error(handoff_chips);
      doppler_error(handoff_hz);
      $display("cycle %0d: PULL_IN, handoff %0.3f chips and %0.1f Hz (%0.2f bins) from the stimulus", cycle,
               handoff_chips, handoff_hz, handoff_hz / bin_hz);
      if (handoff_chips > 0.5 || handoff_chips < -0.5)
        fail($sformatf("handoff %0.3f chips from the received code", handoff_chips));
      if (handoff_hz > bin_hz || handoff_hz < -bin_hz)
        fail($sformatf("handoff %0.1f Hz from the carrier, more than a bin", handoff_hz));
    end

    // PULL_IN to TRACK, without a return to the search
    if (pulled_in) begin
      do begin
        repeat (5000) @(posedge clk);
        read_status(status);
        state = int'(status[2:0]);
      end while (state == ST_PULL_IN && cycle - pull_in_cycle < track_limit);
      if (state == ST_TRACK) begin
        tracked = 1'b1;
        track_cycle = cycle;
        apb.write(REG_IRQ_STATUS, 32'h1 << (IRQ_CH_STRIDE + IRQ_LOCK_LOSS));
        $display("cycle %0d: TRACK %0d cycles (%0.1f ms) after PULL_IN", cycle, cycle - pull_in_cycle,
                 real'(cycle - pull_in_cycle) / 81920.0);
        read_all_words("at TRACK");
      end else if (state == ST_PULL_IN) begin
        fail($sformatf("no TRACK within %0d cycles of PULL_IN", track_limit));
      end else begin
        fail($sformatf("PULL_IN left for state %0d after %0d cycles", state, cycle - pull_in_cycle));
      end
    end

    // TRACK held while the frames arrive; a loss is counted and the channel
    // left to reacquire by itself
    if (tracked) begin
      bit in_track;
      in_track = 1'b1;
      do begin
        repeat (20000) @(posedge clk);
        read_status(status);
        state = int'(status[2:0]);
        apb.read(REG_IRQ_STATUS, data);
        if (data[IRQ_CH_STRIDE+IRQ_LOCK_LOSS] || (in_track && state != ST_TRACK)) begin
          losses++;
          apb.write(REG_IRQ_STATUS, 32'h1 << (IRQ_CH_STRIDE + IRQ_LOCK_LOSS));
          $display("cycle %0d: lock lost %0d cycles after TRACK, state %0d", cycle, cycle - track_cycle, state);
        end
        in_track = state == ST_TRACK;
        ring_drain(RING_CH1, 1);
      end while ((frames1 == 0 || gbm_sb_matched(link1) < frames1) && cycle - track_cycle < frame_limit);
      end_cycle = cycle;
      if (losses != 0) fail($sformatf("%0d losses of lock after TRACK", losses));
      if (frames1 > 0 && gbm_sb_matched(link1) < frames1)
        fail($sformatf("%0d of %0d frames delivered within %0d cycles of TRACK", gbm_sb_matched(link1), frames1,
                       frame_limit));
      if (state != ST_TRACK || !status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
        fail($sformatf("status 0x%04h at the end, TRACK with code and carrier lock expected", status[13:0]));
      code_error(final_chips);
      doppler_error(final_hz);
      $display("cycle %0d: %0d frames after %0d cycles of TRACK, code %0.3f chips and Doppler %0.1f Hz from the stimulus",
               cycle, gbm_sb_matched(link1), cycle - track_cycle, final_chips, final_hz);
      check_gaps(1);
      read_all_words("after the frames");
    end
    if (mon_errors != 0) fail($sformatf("%0d weak-search monitor errors", mon_errors));

    delivered = ring_link[1] >= 0 ? gbm_sb_matched(link1) : 0;
    outcome = test_errors == 0 ? "PASS" : "FAIL";
    $display("RESULT weak_track sf %0d snr %0.1f spacing %0d seed %0d doppler %0.1f searches %0d handoff_chips %0.3f handoff_bins %0.3f track %0d track_ms %0.2f losses %0d delivered %0d held_ms %0.2f code_chips %0.3f doppler_hz %0.1f errors %0d %s",
             sf1, snr1, spacing1, stim_seed, doppler1, searches, handoff_chips, handoff_hz / bin_hz, tracked,
             tracked ? real'(track_cycle - pull_in_cycle) / 81920.0 : -1.0, losses, delivered,
             tracked ? real'(end_cycle - track_cycle) / 81920.0 : 0.0, final_chips, final_hz, test_errors, outcome);
    finish_test();
  end
endmodule
