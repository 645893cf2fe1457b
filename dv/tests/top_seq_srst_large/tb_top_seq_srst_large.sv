// Top level, large build: soft reset of channel 1 in each sequencer state while channel 0 tracks
`timescale 1ns / 1ps
`define GB_WATCHDOG 24000000
module tb_top_seq_srst_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam int SYMBOLS = 512;
  localparam logic [31:0] CTRL_ON = 32'h1 << CH_CTRL_ENABLE;
  localparam logic [31:0] CTRL_SRST = (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_SRST);

  // Channel 1 gets one FLL update and one failed search before HOLDOFF, so
  // noise takes it there quickly. HOLDOFF lasts two ticks of 2^20 cycles.
  localparam logic [31:0] CH1_LIMITS = (REG_CH_LIMITS_RST & 32'hFF00_0000) | (32'd1 << LIMIT_SEARCHES_LSB) |
                                       (32'd2 << LIMIT_HOLDOFF_LSB) | (32'd16 << LIMIT_PULL_IN_LSB);

  chandle ch1_signal;
  chandle ch1_noise;
  int resets_done = 0;

  // Release the soft reset and start the next transfer in the very next
  // cycle, a write of CH_THETA of the same channel.
  task automatic release_then_access(int ch, logic [31:0] theta, output int waits);
    @(posedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= ch_reg(ch, REG_CH_CTRL);
    apb.pwdata <= CTRL_ON;
    apb.pstrb <= 4'hF;
    @(posedge clk);
    apb.penable <= 1'b1;
    do @(posedge clk); while (apb.pready !== 1'b1);
    apb.penable <= 1'b0;
    apb.paddr <= ch_reg(ch, REG_CH_THETA);
    apb.pwdata <= theta;
    @(posedge clk);
    apb.penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (apb.pready !== 1'b1 && waits < 100) begin
      waits++;
      @(posedge clk);
    end
    if (apb.pslverr === 1'b1) fail("PSLVERR on the access right after the soft reset");
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b0;
  endtask

  task automatic check_channel0(string when);
    logic [31:0] status;
    logic [31:0] irq_seen;
    read_status(0, status);
    if (int'(status[2:0]) != ST_TRACK) fail($sformatf("%s: channel 0 in state %0d, not TRACK", when, status[2:0]));
    read_irq(irq_seen);
    if (irq_seen[IRQ_LOCK_LOSS] || irq_seen[IRQ_TRACK])
      fail($sformatf("%s: channel 0 left TRACK since the first lock (interrupts 0x%06h)", when, irq_seen[23:0]));
  endtask

  // soft reset of channel 1 in the given state
  task automatic soft_reset(int state, string name);
    logic [31:0] status;
    logic [31:0] irq_seen;
    longint unsigned start;
    int waits;
    logic [31:0] theta;

    read_status(1, status);
    if (int'(status[2:0]) != state) begin
      fail($sformatf("%s: channel 1 left the state before the soft reset (state %0d)", name, status[2:0]));
      return;
    end
    apb.write(REG_IRQ_STATUS, 32'(irq_bit(1, IRQ_SRST_DONE)));
    apb.write(ch_reg(1, REG_CH_CTRL), CTRL_SRST);
    start = cycle;
    do read_status(1, status); while (!status[CH_STATUS_SRST_ACK] && cycle - start < 600000);
    $display("cycle %0d: soft reset in %s acknowledged after %0d cycles", cycle, name, cycle - start);
    if (!status[CH_STATUS_SRST_ACK]) fail($sformatf("%s: no SRST_ACK within 600,000 cycles", name));
    if (int'(status[2:0]) != ST_IDLE) fail($sformatf("%s: state %0d in soft reset, IDLE expected", name, status[2:0]));
    read_irq(irq_seen);
    if (!irq_seen[IRQ_CH_STRIDE+IRQ_SRST_DONE]) fail($sformatf("%s: no SRST_DONE interrupt", name));
    repeat (2000) @(posedge clk);
    read_status(1, status);
    if (!status[CH_STATUS_SRST_ACK] || int'(status[2:0]) != ST_IDLE)
      fail($sformatf("%s: channel 1 status 0x%04h while held in soft reset", name, status[13:0]));
    check_channel0($sformatf("soft reset in %s", name));

    theta = REG_CH_THETA_RST + 32'(resets_done + 1);
    release_then_access(1, theta, waits);
    if (waits != 0) fail($sformatf("%s: %0d wait states on the access after the soft reset", name, waits));
    apb.expect_read(ch_reg(1, REG_CH_THETA), theta);
    read_status(1, status);
    if (status[CH_STATUS_SRST_ACK]) fail($sformatf("%s: SRST_ACK still set after the release", name));
    resets_done++;
  endtask

  task automatic reach(int ch, int state, longint unsigned limit, int unsigned poll, output bit reached);
    wait_state(ch, state, limit, reached, poll);
    if (!reached) fail($sformatf("channel %0d did not reach state %0d within %0d cycles", ch, state, limit));
  endtask

  initial begin
    bit reached;
    logic [31:0] status;
    real error_hz;

    source[0] = make_track_source(301, 0.0, 1200.0, 0.0, 450.2, 12, 3, SYMBOLS, 3001);
    ch1_signal = make_track_source(311, 0.0, -300.0, 0.0, 87.9, 12, 6, SYMBOLS, 3011);
    ch1_noise = make_noise_source(312);
    source[1] = ch1_noise;
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;

    hard_reset();
    track_config(0, 12);
    track_config(1, 12, 0, 1, 1, CH1_LIMITS);
    channel_start(0);
    reach(0, ST_TRACK, 6000000, 2000, reached);
    if (!reached) finish_test();
    repeat (20000) @(posedge clk);
    apb.write(REG_IRQ_STATUS, 32'hFF_FFFF);
    check_channel0("before channel 1 starts");

    // FREQ_ACQ, in the middle of the first capture
    channel_start(1);
    reach(1, ST_FREQ_ACQ, 1000, 10, reached);
    repeat (100000) @(posedge clk);
    soft_reset(ST_FREQ_ACQ, "FREQ_ACQ");

    // HOLDOFF after the update limit on noise
    reach(1, ST_HOLDOFF, 3000000, 1000, reached);
    if (reached) begin
      repeat (10000) @(posedge clk);
      soft_reset(ST_HOLDOFF, "HOLDOFF");
    end

    // with the signal: CODE_SEARCH, PULL_IN and TRACK, and room for a few
    // updates and searches, committed at once outside TRACK
    apb.write(ch_reg(1, REG_CH_FLL), (REG_CH_FLL_RST & 32'h00FF_0FFF) | (32'd1 << FLL_LOCK_COUNT_LSB) |
              (32'd8 << FLL_UPDATE_LIMIT_LSB));
    apb.write(ch_reg(1, REG_CH_LIMITS), REG_CH_LIMITS_RST);
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    source[1] = ch1_signal;
    reach(1, ST_CODE_SEARCH, 3000000, 200, reached);
    if (reached) begin
      repeat (5000) @(posedge clk);
      soft_reset(ST_CODE_SEARCH, "CODE_SEARCH");
      reach(1, ST_PULL_IN, 4000000, 8, reached);
      if (reached) soft_reset(ST_PULL_IN, "PULL_IN");
      if (reached) reach(1, ST_TRACK, 6000000, 1000, reached);
      if (reached) soft_reset(ST_TRACK, "TRACK");
      if (reached) begin
        reach(1, ST_TRACK, 6000000, 1000, reached);
        if (reached) begin
          // three carrier-loop time constants at SF 12 before the frequency check
          repeat (170000) @(posedge clk);
          check_doppler(1, ch1_signal, 40.0, error_hz);
          read_status(1, status);
          if (int'(status[2:0]) != ST_TRACK) fail("channel 1 lost its relock");
        end
      end
    end
    check_channel0("at the end");
    $display("%0d of 5 soft resets done", resets_done);
    if (resets_done != 5) fail($sformatf("soft reset reached in %0d of the 5 states", resets_done));
    check_probes();
    finish_test();
  end
endmodule
