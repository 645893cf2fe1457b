// Top level, large build: a measurement epoch in the cycle of both FFT requests
`timescale 1ns / 1ps
`define GB_WATCHDOG 6000000
module tb_top_meas_fft_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"
  import gb_fft_grant_pkg::*;

  localparam logic [31:0] CH1_INIT = 32'h03FF_0155;
  localparam int PERIOD = 4096;
  localparam logic [31:0] BOTH = 32'h3;
  localparam int STATE_FREQ_ACQ = 1;

  int probe0;
  int probe1;

  // first cycle at or after from in which the channel's FFT request is high
  function automatic longint first_request(int probe, longint unsigned from, longint unsigned to);
    for (longint unsigned t = from; t <= to; t++) begin
      int slot;
      slot = int'(t % HIST);
      if (hist_cycle[probe][slot] == t && hist[probe][slot].fll_req) return longint'(t);
    end
    return -1;
  endfunction

  task automatic start_pass();
    hard_reset();
    meas_after_reset();
    apb.write(ch_reg(1, REG_CH_CODE_INIT), CH1_INIT);
    for (int c = 0; c < 2; c++) track_config(c, 12);
    meas_ring_setup(32'h3000_0000, 32'h0000_2000);
    dma_start();
  endtask

  initial begin
    longint unsigned access;
    longint unsigned issue;
    longint latency;
    longint rise[2];
    longint unsigned epoch_sample;
    longint unsigned periodic_access;
    logic [31:0] data;
    bit found;
    int first_update;

    source[0] = make_noise_source(401);
    source[1] = make_noise_source(402);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;

    // pass 1: one write of both enables, and the latency from its setup
    // cycle to the FFT requests
    start_pass();
    repeat (100) @(posedge clk);
    write_at_next_edge(REG_CH_ENABLE, BOTH, access);
    repeat (2000) @(posedge clk);
    apb.read(REG_CH_ENABLE, data);
    if (data !== BOTH) fail($sformatf("CH_ENABLE reads 0x%08h after a write of 0x3", data));
    for (int c = 0; c < 2; c++) begin
      apb.read(ch_reg(c, REG_CH_CTRL), data);
      if (data !== (32'h1 << CH_CTRL_ENABLE)) fail($sformatf("channel %0d: CH_CTRL 0x%08h after the CH_ENABLE write", c, data));
    end
    probe0 = probe_of_key(REG_CH_CODE_INIT_RST & 32'h3FF);
    probe1 = probe_of_key(CH1_INIT & 32'h3FF);
    if (probe0 < 0 || probe1 < 0) begin
      fail("no phase probe for one of the channels");
      finish_test();
    end
    rise[0] = first_request(probe0, access - 2, access + 1500);
    rise[1] = first_request(probe1, access - 2, access + 1500);
    if (rise[0] < 0 || rise[1] < 0) begin
      fail($sformatf("FFT requests within 1,500 cycles of the enable write: channel 0 at %0d, channel 1 at %0d", rise[0],
                     rise[1]));
      finish_test();
    end
    if (rise[0] != rise[1]) fail($sformatf("channel 0 requests the FFT in cycle %0d, channel 1 in cycle %0d", rise[0], rise[1]));
    if (rise[0] != longint'(access) + 2)
      fail($sformatf("FFT requests in cycle %0d, the second cycle after the access cycle %0d expected", rise[0], access));
    latency = rise[0] - longint'(access - 2);
    $display("both channels request the FFT %0d cycles after the cycle the CH_ENABLE write is issued in", latency);

    // pass 2: the same write, with a periodic epoch detected in the cycle of
    // both requests' rise
    start_pass();
    apb.write(REG_MEAS_PERIOD, 32'(PERIOD));
    write_at_next_edge(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC, periodic_access);
    meas_period_expected = PERIOD;
    repeat (100) @(posedge clk);
    // epochs fire in detect cycles s + kP - 1, s = access + 1
    epoch_sample = periodic_access + 1 + PERIOD;
    while (epoch_sample - 1 < core_cycle + 200 + longint'(latency)) epoch_sample += PERIOD;
    issue = epoch_sample - 1 - longint'(latency);
    while (core_cycle < issue) @(negedge clk);
    apb.write(REG_CH_ENABLE, BOTH);
    repeat (PERIOD) @(posedge clk);
    meas_drain();

    // both requests rose in the epoch's detect cycle
    begin
      longint unsigned d;
      int slot;
      int previous;
      d = epoch_sample - 1;
      slot = int'(d % HIST);
      previous = int'((d - 1) % HIST);
      if (!(hist[probe0][slot].fll_req && !hist[probe0][previous].fll_req && hist[probe1][slot].fll_req &&
            !hist[probe1][previous].fll_req))
        fail($sformatf("in the epoch's detect cycle %0d: channel 0 request %b (before %b), channel 1 request %b (before %b)",
                       d, hist[probe0][slot].fll_req, hist[probe0][previous].fll_req, hist[probe1][slot].fll_req,
                       hist[probe1][previous].fll_req));
      else $display("both FFT requests rise in cycle %0d, the detect cycle of the epoch of sample %0d", d, epoch_sample);
    end

    // its record: every field of sample d + 1, checked against the channels'
    // outputs of that cycle by the payload check, both channels in FREQ_ACQ
    found = 1'b0;
    for (int r = 0; r + MEAS_WORDS <= meas_words.size(); r += MEAS_WORDS) begin
      if ({meas_words[r+1][15:0], meas_words[r]} == epoch_sample) begin
        found = 1'b1;
        if (meas_words[r+1][18:16] !== 3'b001)
          fail($sformatf("record of sample %0d: trigger bits %b, the periodic epoch alone expected", epoch_sample,
                         meas_words[r+1][18:16]));
        for (int c = 0; c < 2; c++)
          if (int'(meas_words[r+MREC_CH0+MREC_CH_WORDS*c+MREC_CH_PHASE][26:24]) != STATE_FREQ_ACQ)
            fail($sformatf("record of sample %0d: channel %0d in state %0d, FREQ_ACQ expected", epoch_sample, c,
                           meas_words[r+MREC_CH0+MREC_CH_WORDS*c+MREC_CH_PHASE][26:24]));
      end
    end
    if (!found) fail($sformatf("no record of sample %0d", epoch_sample));

    // the grant: channel 0 in the cycle after the requests, channel 1 only
    // after channel 0's job, then the channels in turn
    while (grant_cycle.size() < 4 && core_cycle < 5000000) meas_run(50000);
    if (grant_cycle.size() < 4) fail($sformatf("%0d FLL grants after the CH_ENABLE write", grant_cycle.size()));
    else begin
      longint unsigned first_done = 0;
      foreach (update_probe[i])
        if (first_done == 0 && update_probe[i] == probe0 && update_cycle[i] >= epoch_sample) first_done = update_cycle[i];
      if (grant_cycle[0] != epoch_sample || grant_chan[0] != 0)
        fail($sformatf("first FLL grant in cycle %0d to channel %0d, channel 0 in cycle %0d expected", grant_cycle[0],
                       grant_chan[0], epoch_sample));
      if (grant_chan[1] != 1 || first_done == 0 || grant_cycle[1] <= first_done)
        fail($sformatf("second FLL grant in cycle %0d to channel %0d, channel 1 after channel 0's update in cycle %0d",
                       grant_cycle[1], grant_chan[1], first_done));
      for (int i = 2; i < 4; i++)
        if (grant_chan[i] != i % 2) fail($sformatf("FLL grant %0d to channel %0d while both request", i, grant_chan[i]));
      $display("FLL grants in cycles %0d, %0d, %0d and %0d to channels %0d, %0d, %0d and %0d", grant_cycle[0],
               grant_cycle[1], grant_cycle[2], grant_cycle[3], grant_chan[0], grant_chan[1], grant_chan[2],
               grant_chan[3]);
    end

    // FLL jobs: channel 0 first after reset, then the channels in turn
    while (update_probe.size() < 4 && core_cycle < 5000000) meas_run(50000);
    first_update = -1;
    for (int i = 0; i < update_probe.size(); i++) begin
      if (update_cycle[i] < epoch_sample) continue;
      if (first_update < 0) first_update = i;
    end
    $display("%0d FLL updates after the epoch", first_update < 0 ? 0 : update_probe.size() - first_update);
    if (first_update < 0 || update_probe.size() - first_update < 4) fail("fewer than four FLL updates after the epoch");
    else begin
      if (update_probe[first_update] != probe0) fail("the first FLL job after the epoch is not channel 0's");
      for (int i = first_update + 1; i < first_update + 4; i++)
        if (update_probe[i] == update_probe[i-1])
          fail($sformatf("FLL updates %0d and %0d both of one channel while both request", i - 1, i));
    end
    meas_report();
    finish_test();
  end
endmodule
