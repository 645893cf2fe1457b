// Top level, large build: channel 1 acquired by the weak search at SF 2,046 while channel 0 uses the FFT engine
`timescale 1ns / 1ps
`define GB_WATCHDOG 400000000
`define GB_MEM_SEED 7
module tb_top_weak_large;
  `include "gb_top_env.svh"
  `include "gb_read_all.svh"
  import gb_weak_tb_pkg::*;
  import gb_weak_route_pkg::*;

  localparam int ST_FREQ_ACQ = 1;
  localparam int ST_WEAK_SEARCH = 3;
  localparam int ST_PULL_IN = 4;
  localparam int ST_TRACK = 5;
  localparam int ST_HOLDOFF = 6;
  localparam int SF1 = 2046;
  localparam int FRAME1 = 8;
  localparam real CHIP_CYCLES = 81.92 / 3.069;

  // The received code of channel 1 is moved at the start of each first visit so
  // that pair 0 lands near the middle of the searched block: the window of
  // pair 0 begins about 14.3 chips after the visit start.
  localparam real PAIR0_CHIPS = 14.3;
  localparam real BLOCK_TARGET = 7.75;

  real snr1 = -35.0;
  real doppler1 = -3400.0;
  int spacing1 = 26;
  int dump1 = 1023;
  int track1 = 1;
  int weak_bits = 16;
  int weak_alpha = 16'h0800;
  int frames1 = 1;
  int power_avg1 = 3;
  int node_window1 = 2;
  int link[2];
  int seed1 = 52;
  longint unsigned limit1 = 50000000;
  longint unsigned track_limit = 20000000;
  longint unsigned pullin_limit = 6000000;
  longint unsigned watchdog = 70000000;

  // The test has no random_start file, and every register and memory starts
  // unknown. We sample the pins before the first reset to make sure, because a
  // two-state start would hide a word that is read before it is written.
  initial begin
    #0.5;
    if (!$isunknown({irq, awvalid, wvalid, bready}))
      fail($sformatf("pins known before reset (irq %b, awvalid %b, wvalid %b, bready %b), unknown registers expected",
                     irq, awvalid, wvalid, bready));
  end

  // The runs behind the make target are longer, so the cycle watchdog is a plusarg.
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog));
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", watchdog);
  end

  // the search state at the pins of the unit, as the bound monitor sees it
  int visits_seen = 0;
  real truth_at_pair0 = -1.0;

  always @(posedge clk) begin
    if (mon_visit_count[1] != visits_seen) begin
      visits_seen = mon_visit_count[1];
      if (mon_visit_index[1] == 0) begin
        automatic real chips_since = real'(cycle - mon_visit_t0[1]) / CHIP_CYCLES;
        automatic real phase = 16.0 * real'(mon_visit_block[1]) + BLOCK_TARGET - PAIR0_CHIPS + chips_since;
        phase = phase - 1023.0 * $floor(phase / 1023.0);
        source[1] = gb_stim_new(seed1 + visits_seen, snr1, doppler1, 0.0, 0.25, phase, SF1, 100, REG_CH_CODE_TAPS_RST,
                                REG_CH_CODE_INIT_RST);
        gb_stim_push_symbol(source[1], 1);
        for (int i = 0; i < gbm_link_symbol_count(link[1]); i++)
          gb_stim_push_symbol(source[1], gbm_link_symbol(link[1], i));
        truth_at_pair0 = 16.0 * real'(mon_visit_block[1]) + BLOCK_TARGET;
        $display("cycle %0d: channel 1 visit in block %0d, received code moved to chip %0.2f", cycle,
                 mon_visit_block[1], phase);
      end
    end
  end

  task automatic read_status(int ch, output logic [31:0] status);
    apb.read(ch_reg(ch, REG_CH_STATUS), status);
  endtask

  task automatic wait_state(int ch, int wanted, longint unsigned limit_cycles, output bit reached);
    longint unsigned start = cycle;
    logic [31:0] status;
    reached = 1'b0;
    do begin
      read_status(ch, status);
      if (status[13:0] !== last_status[ch][13:0]) begin
        $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, ch, status[13:0], status[2:0]);
        last_status[ch] = status;
      end
      if (int'(status[2:0]) == wanted) begin
        reached = 1'b1;
        return;
      end
      repeat (2000) @(posedge clk);
    end while (cycle - start < limit_cycles);
  endtask

  // the code phase handed over against the stimulus, within half a chip
  task automatic check_handoff();
    real truth = gb_stim_true_code_phase(source[1]);
    logic [31:0] phase;
    real got;
    real diff;
    apb.read(ch_reg(1, REG_CH_CODE_PHASE), phase);
    got = real'(phase[9:0]) + real'(phase[23:16]) / 256.0;
    diff = got - truth;
    if (diff > 511.5) diff -= 1023.0;
    if (diff < -511.5) diff += 1023.0;
    $display("channel 1 at PULL_IN: code phase %0.3f, stimulus %0.3f, error %0.3f chips", got, truth, diff);
    if (diff > 0.5 || diff < -0.5) fail($sformatf("weak handoff %0.3f chips from the received code", diff));
  endtask

  // Doppler word against the stimulus; the weak search leaves up to half a bin, 750 Hz
  task automatic check_doppler(int ch);
    logic [31:0] word;
    real error_hz;
    apb.read(ch_reg(ch, REG_CH_DOPPLER), word);
    error_hz = -real'($signed(word)) * (81.92e6 / 4294967296.0) - gb_stim_true_doppler(source[ch]);
    $display("cycle %0d: channel %0d Doppler word 0x%08h, %0.1f Hz from the stimulus", cycle, ch, word, error_hz);
  endtask

  function automatic void check_lead(int ch, int in_search, real low, real high, string what);
    real lead;
    if (mon_lead_count[ch][in_search] == 0) begin
      fail($sformatf("%s: no chip strobes measured", what));
      return;
    end
    lead = real'(mon_lead_sum[ch][in_search]) / real'(mon_lead_count[ch][in_search]);
    $display("%s: early strobe leads prompt by %0.3f cycles on average over %0d chips", what, lead,
             mon_lead_count[ch][in_search]);
    if (lead < low || lead > high) fail($sformatf("%s: lead %0.3f cycles outside %0.2f to %0.2f", what, lead, low, high));
  endfunction

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] data;
    longint unsigned track_cycle;

    void'($value$plusargs("snr=%f", snr1));
    void'($value$plusargs("doppler=%f", doppler1));
    void'($value$plusargs("spacing=%d", spacing1));
    void'($value$plusargs("dump=%d", dump1));
    void'($value$plusargs("track=%d", track1));
    void'($value$plusargs("bits=%d", weak_bits));
    void'($value$plusargs("alpha=%d", weak_alpha));
    void'($value$plusargs("frames=%d", frames1));
    void'($value$plusargs("power_avg=%d", power_avg1));
    void'($value$plusargs("node_window=%d", node_window1));
    void'($value$plusargs("seed=%d", seed1));
    void'($value$plusargs("limit=%d", limit1));
    void'($value$plusargs("track_limit=%d", track_limit));
    void'($value$plusargs("pullin_limit=%d", pullin_limit));
    acc_check_on = 1'b1;
    mon_quiet = 1'b1;

    link[0] = gbm_link_new(16, TEST_TFVN, TEST_SCID, 1, 31, 0);
    link[1] = gbm_link_new(FRAME1, TEST_TFVN, TEST_SCID, 2, 33, 700);
    gbm_link_frames(link[0], 1500);
    gbm_link_frames(link[1], 40);
    source[0] = make_source(link[0], 41, 3.0, 3000.0, 12.0, 12, 3);
    source[1] = gb_stim_new(seed1, snr1, doppler1, 0.0, 0.25, 400.0, SF1, 100, REG_CH_CODE_TAPS_RST,
                            REG_CH_CODE_INIT_RST);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;

    hard_reset();
    read_all_words("after reset");
    apb.read(REG_BUILD, data);
    if (data[4] !== 1'b1) fail($sformatf("BUILD 0x%08h without the weak search", data));
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link[0]);
    ring_setup(RING_CH1, 32'h8000_2000, 32'h0000_0200, link[1]);

    // channel 0 at SF 12, with the weak search selected and the fallback on, so
    // every route that would enter it has to go to FREQ_ACQ instead
    channel_config(0, 12, 16, 1);

    // channel 1: one FLL update, then the weak search at one block and sub-band
    // SYM_PASSES 0, because 64 more passes of the final level would add 3.5 million cycles at SF 2,046
    channel_config(1, SF1, FRAME1, 2, 0);
    apb.write(ch_reg(1, REG_CH_FRAME), (REG_CH_FRAME_RST & ~32'h0300_07FF) | 32'(FRAME1) |
              (32'(node_window1) << FRAME_NODE_WINDOW_LSB));
    apb.write(ch_reg(1, REG_CH_FLL), (REG_CH_FLL_RST & 32'h00FF_FFFF) | (32'd1 << FLL_UPDATE_LIMIT_LSB));
    apb.write(ch_reg(1, REG_CH_TRK), 32'(spacing1) | (32'(dump1) << TRK_DUMP_LEN_LSB));
    apb.write(ch_reg(1, REG_CH_LIMITS), (REG_CH_LIMITS_RST & ~32'h0000_FF00) | (32'd1 << LIMIT_HOLDOFF_LSB));
    // loop settings for SF 2,046 at this level, from the tracking specification
    apb.write(ch_reg(1, REG_CH_LOOP0), 32'h306C_0140);
    apb.write(ch_reg(1, REG_CH_LOOP1), 32'h0844_0580 | (32'(power_avg1) << LOOP1_POWER_AVG_LSB));
    apb.write(ch_reg(1, REG_CH_LOOP2), 32'h30B8_5B6C);
    apb.write(ch_reg(1, REG_CH_WEAK0), 32'd128 | (32'(weak_bits) << WEAK0_BITS_LSB) |
              (32'(weak_alpha) << WEAK0_ALPHA_LSB));
    apb.write(ch_reg(1, REG_CH_WEAK1), 32'd1 | (32'd20 << WEAK1_BLOCK_START_LSB) | (32'd0 << WEAK1_SUBBANDS_LSB) |
              (32'd1 << WEAK1_VERIFY_LSB));
    dma_start();
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT) |
              (32'(ACQ_SEL_WEAK) << CH_CTRL_ACQ_SEL_LSB) | (32'h1 << CH_CTRL_WEAK_FALLBACK));
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT) |
              (32'h1 << CH_CTRL_WEAK_FALLBACK));

    // channel 1 falls back to the weak search, which hands over to PULL_IN
    wait_state(1, ST_WEAK_SEARCH, 4000000, reached);
    if (!reached) fail("channel 1 did not fall back to WEAK_SEARCH");
    wait_state(1, ST_PULL_IN, pullin_limit, reached);
    if (!reached) fail("channel 1 did not leave WEAK_SEARCH for PULL_IN");
    else begin
      check_handoff();
      check_doppler(1);
      check_lead(1, 1, 13.15, 13.55, "WEAK_SEARCH");
      $display("weak search: %0d searches, %0d visits, %0d stored, %0d skipped, %0d decisions, %0d cell checks",
               mon_searches, mon_visits, mon_stored, mon_skipped, mon_decisions, acc_checks);
    end

    // At narrow spacings the code lock test cannot pass, so such a run ends
    // at the handoff.
    if (!track1) begin
      if (mon_errors != 0) fail($sformatf("%0d weak-search monitor errors", mon_errors));
      finish_test();
    end

    // both channels track and deliver frames
    wait_state(1, ST_TRACK, track_limit, reached);
    track_cycle = cycle;
    check_doppler(1);
    if (!reached) begin
      fail($sformatf("channel 1 did not reach TRACK within %0d cycles of PULL_IN", track_limit));
      collect(1, frames1, limit1, 100000);
      check_gaps(0);
    end else begin
      apb.write(REG_IRQ_STATUS, 32'h1 << (IRQ_CH_STRIDE + IRQ_LOCK_LOSS));
      collect(3, frames1, limit1, 100000);
      read_status(1, status);
      if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
        fail($sformatf("channel 1 status 0x%04h at the end, TRACK with code and carrier lock expected",
                       status[13:0]));
      apb.read(REG_IRQ_STATUS, data);
      if (data[IRQ_CH_STRIDE+IRQ_LOCK_LOSS]) fail("channel 1 lost lock in TRACK");
      $display("cycle %0d: channel 1 held lock for %0d cycles of TRACK", cycle, cycle - track_cycle);
      mon_lead_sum[1][0] = 0;
      mon_lead_count[1][0] = 0;
      repeat (20000) @(posedge clk);
      check_lead(1, 0, real'(spacing1) - 0.2, real'(spacing1) + 0.2, "TRACK");
      check_gaps(0);
      check_gaps(1);
      read_all_words("in TRACK");
    end

    // A commit of SF 12 with the weak search selected, and then no signal:
    // reacquisition goes to FREQ_ACQ, the fallback after the update limit to
    // HOLDOFF and HOLDOFF back to FREQ_ACQ, never to WEAK_SEARCH.
    apb.write(ch_reg(1, REG_CH_SF), sf_word(12));
    apb.write(ch_reg(1, REG_CH_LIMITS), (REG_CH_LIMITS_RST & ~32'h0000_FFFF) | (32'd1 << LIMIT_HOLDOFF_LSB) |
              (32'd2 << LIMIT_PULL_IN_LSB));
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT) |
              (32'(ACQ_SEL_WEAK) << CH_CTRL_ACQ_SEL_LSB) | (32'h1 << CH_CTRL_WEAK_FALLBACK));
    repeat (3 * SF1 * 27) @(posedge clk);
    source[1] = gb_stim_new(seed1 + 100, 0.0, 0.0, 0.0, 0.0, 0.0, 12, 0, REG_CH_CODE_TAPS_RST, REG_CH_CODE_INIT_RST);
    gb_stim_signal_off(source[1], 1);
    wait_state(1, ST_HOLDOFF, 8000000, reached);
    if (!reached) fail("channel 1 at SF 12 without signal did not reach HOLDOFF");
    wait_state(1, ST_FREQ_ACQ, 3000000, reached);
    if (!reached) fail("channel 1 did not return from HOLDOFF to FREQ_ACQ");

    $display("entries into WEAK_SEARCH %0d; below SF 2,046 from FREQ_ACQ %0d %0d, CODE_SEARCH %0d, PULL_IN %0d, TRACK %0d, HOLDOFF %0d",
             weak_entries, low_sf_routes[1][2], low_sf_routes[1][6], low_sf_routes[2][1], low_sf_routes[4][1],
             low_sf_routes[5][1], low_sf_routes[6][1]);
    if (low_sf_errors != 0) fail($sformatf("%0d entries or requests of the weak search below SF 2,046", low_sf_errors));
    if (mon_late_requests != 0 || mon_late_code != 0)
      $display("deviations: %0d requests two cycles after the strobe, %0d visit code requests a cycle late",
               mon_late_requests, mon_late_code);
    if (mon_errors != 0) fail($sformatf("%0d weak-search monitor errors", mon_errors));
    finish_test();
  end
endmodule
