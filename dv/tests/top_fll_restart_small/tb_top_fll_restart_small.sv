// Top level, small build: acquisition attempts start from the Doppler centre word
`timescale 1ns / 1ps
`define GB_WATCHDOG 36000000
module tb_top_fll_restart_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam real FS_HZ = 81.92e6;
  localparam real SIGNAL_HZ = 10.0e3;
  localparam int UPDATE_LIMIT = 4;
  localparam int HOLDOFF_UNITS = 1;
  localparam int POLL = 5000;

  // Reacquisition bound once the signal is on: the rest of an attempt in
  // progress (UPDATE_LIMIT updates of about 500,000 cycles), one HOLDOFF of
  // 2^20 cycles, three updates from 2 kHz at weight 0.75 to get inside the
  // lock bound, then the search and pull-in, which take well under 400,000
  // cycles at SF 12.
  localparam longint REACQ_BOUND = longint'(UPDATE_LIMIT + 3) * 500000 + longint'(HOLDOFF_UNITS) * 1048576 + 400000;

  function automatic logic [31:0] word_of(real rf_doppler_hz);
    return 32'($rtoi(-rf_doppler_hz * 4294967296.0 / FS_HZ + (rf_doppler_hz > 0.0 ? -0.5 : 0.5)));
  endfunction

  task automatic fll_write(int peak_log2);
    logic [31:0] value;
    value = (REG_CH_FLL_RST & 32'h00FF_01FF) | (32'(peak_log2) << FLL_PEAK_LOG2_LSB) |
            (32'd1 << FLL_LOCK_COUNT_LSB) | (32'(UPDATE_LIMIT) << FLL_UPDATE_LIMIT_LSB);
    apb.write(ch_reg(0, REG_CH_FLL), value);
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
  endtask

  // Poll the channel for a number of FREQ_ACQ entries. At every entry the
  // Doppler word must equal the centre, and with hold set it must never leave it.
  int prev_state = -1;

  task automatic watch_attempts(string name, logic [31:0] centre, int entries_wanted, bit hold,
                                longint unsigned limit_cycles, output int entries, output longint max_step);
    logic [31:0] status;
    logic [31:0] word;
    longint unsigned start = cycle;
    int state;
    longint step;
    entries = 0;
    max_step = 0;
    while (entries < entries_wanted && cycle - start < limit_cycles) begin
      read_status(0, status);
      state = int'(status[2:0]);
      apb.read(ch_reg(0, REG_CH_DOPPLER), word);
      step = longint'($signed(word)) - longint'($signed(centre));
      if (step < 0) step = -step;
      if (step > max_step) max_step = step;
      if (state != prev_state) begin
        $display("cycle %0d: %s, state %0d, status 0x%04h, CH_DOPPLER %0d", cycle, name, state, status[13:0],
                 $signed(word));
        if (state == ST_FREQ_ACQ) begin
          entries++;
          if (word !== centre)
            fail($sformatf("%s: FREQ_ACQ entry %0d at cycle %0d with CH_DOPPLER %0d, centre %0d", name, entries,
                           cycle, $signed(word), $signed(centre)));
        end
        if (state == ST_PULL_IN || state == ST_TRACK)
          fail($sformatf("%s: state %0d reached with noise only", name, state));
        prev_state = state;
      end
      if (hold && word !== centre)
        fail($sformatf("%s: cycle %0d, CH_DOPPLER %0d walked from the centre %0d", name, cycle, $signed(word),
                       $signed(centre)));
      repeat (POLL) @(posedge clk);
    end
    if (entries < entries_wanted)
      fail($sformatf("%s: %0d FREQ_ACQ entries of %0d within %0d cycles", name, entries, entries_wanted,
                     limit_cycles));
  endtask

  // first attempt after the loss: held word kept, not the centre, and no walk
  task automatic resume_after_loss(input logic [31:0] tracked, input logic [31:0] centre);
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] held;
    longint unsigned start = cycle;
    longint drift;
    int state;
    bit entered = 0;
    while (cycle - start < 6000000) begin
      read_status(0, status);
      state = int'(status[2:0]);
      apb.read(ch_reg(0, REG_CH_DOPPLER), word);
      if (!entered && state == ST_FREQ_ACQ) begin
        entered = 1;
        held = word;
        drift = longint'($signed(word)) - longint'($signed(tracked));
        if (drift < 0) drift = -drift;
        $display("cycle %0d: FREQ_ACQ after loss of lock, CH_DOPPLER %0d, tracked %0d", cycle, $signed(word),
                 $signed(tracked));
        if (word === centre) fail("the first attempt after a loss of lock started from the centre word");
        // 5 kHz is 262,144 LSB: the PLL may move a little in noise before lock drops
        if (drift > 262144) fail($sformatf("held word %0d LSB from the tracked word", drift));
      end else if (entered && state == ST_FREQ_ACQ && word !== held) begin
        fail($sformatf("cycle %0d: CH_DOPPLER %0d walked from the held word %0d in noise", cycle, $signed(word),
                       $signed(held)));
      end
      if (entered && state == ST_HOLDOFF) return;
      if (state == ST_PULL_IN || state == ST_TRACK) begin
        if (entered) fail("PULL_IN or TRACK reached with noise only");
      end
      repeat (POLL) @(posedge clk);
    end
    fail("no FREQ_ACQ attempt followed by HOLDOFF after the loss of lock");
  endtask

  initial begin
    logic [31:0] centre;
    logic [31:0] centre_late;
    logic [31:0] word;
    logic [31:0] data;
    bit reached;
    int entries;
    longint max_step;
    longint unsigned signal_cycle;
    real error_hz;
    chandle noise;
    chandle signal;

    centre = word_of(SIGNAL_HZ + 2000.0);
    centre_late = word_of(SIGNAL_HZ - 3000.0);
    noise = make_noise_source(311);
    signal = make_track_source(312, 0.0, SIGNAL_HZ, 0.0, 517.25, 12, 3, 512, 1312);
    source[0] = noise;
    source_on[0] = 1'b1;

    hard_reset();
    track_config(0, 12, 0, UPDATE_LIMIT, 1);
    apb.write(ch_reg(0, REG_CH_LIMITS), (REG_CH_LIMITS_RST & ~32'h0000_FF00) | (32'(HOLDOFF_UNITS) << LIMIT_HOLDOFF_LSB));
    apb.write(ch_reg(0, REG_CH_DOP_CENTRE), centre);
    apb.read(ch_reg(0, REG_CH_DOP_CENTRE), data);
    if (data !== centre) fail($sformatf("CH_DOP_CENTRE reads 0x%08h after a write of 0x%08h", data, centre));
    channel_start(0);

    // noise at the reset peak test: no update is accepted, so the word stays put
    watch_attempts("noise, reset peak test", centre, 3, 1'b1, 9000000, entries, max_step);

    // noise with every update accepted: the word moves, and each attempt restarts from the centre
    fll_write(0);
    watch_attempts("noise, every update accepted", centre, 3, 1'b0, 10000000, entries, max_step);
    $display("largest distance from the centre with every update accepted: %0d LSB (%0.0f Hz)", max_step,
             real'(max_step) * HZ_PER_LSB);
    if (max_step == 0) fail("the Doppler word never moved with every update accepted, so the restart was not exercised");

    // signal on, reacquisition from the centre
    fll_write(REG_CH_FLL_RST[FLL_PEAK_LOG2_LSB+:FLL_PEAK_LOG2_W]);
    source[0] = signal;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = signal;
    signal_cycle = cycle;
    wait_state(0, ST_TRACK, REACQ_BOUND, reached);
    if (!reached) begin
      fail($sformatf("no TRACK within %0d cycles of the signal coming on", REACQ_BOUND));
      finish_test();
    end
    $display("TRACK %0d cycles after the signal came on, bound %0d", cycle - signal_cycle, REACQ_BOUND);
    repeat (170000) @(posedge clk);
    check_doppler(0, signal, 40.0, error_hz);

    // a centre written in TRACK waits for the next attempt
    apb.write(ch_reg(0, REG_CH_DOP_CENTRE), centre_late);
    for (int i = 0; i < 20; i++) begin
      repeat (10000) @(posedge clk);
      check_doppler(0, signal, 40.0, error_hz);
      read_status(0, data);
      if (int'(data[2:0]) != ST_TRACK) fail($sformatf("cycle %0d: left TRACK after the centre write", cycle));
    end

    // Lose the signal. The first attempt after a loss of lock in TRACK
    // resumes from the word held at the loss, and noise updates are
    // rejected, so the word stays put; the attempt after HOLDOFF starts from
    // the new centre.
    apb.read(ch_reg(0, REG_CH_DOPPLER), word);
    source[0] = noise;
    resume_after_loss(word, centre_late);
    prev_state = ST_HOLDOFF;
    watch_attempts("after HOLDOFF", centre_late, 1, 1'b0, 3000000, entries, max_step);

    check_probes();
    finish_test();
  end
endmodule
