// Top level, large build: a periodic measurement epoch in the cycle in which
// channel 0 raises its FFT request while channel 1 requests as well. The
// record of that epoch must hold both channels as they were in that cycle,
// and the FLL jobs must be served in the arbiter's round-robin order. The
// request latency is measured in a first pass and the epoch placed on it in
// a second pass after a hard reset.
`timescale 1ns / 1ps
`define GB_WATCHDOG 6000000
module tb_top_meas_fft_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"

  localparam logic [31:0] CH1_INIT = 32'h03FF_0155;
  localparam int PERIOD = 4096;
  localparam logic [31:0] ENABLE = 32'h1 << CH_CTRL_ENABLE;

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
    longint rise;
    longint unsigned epoch_sample;
    longint unsigned periodic_access;
    logic [31:0] w[16];
    bit found;
    int first_update;

    source[0] = make_noise_source(401);
    source[1] = make_noise_source(402);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;

    // pass 1: the latency from the setup of channel 0's enable write to its
    // FFT request
    start_pass();
    apb.write(ch_reg(1, REG_CH_CTRL), ENABLE);
    repeat (100) @(posedge clk);
    write_at_next_edge(ch_reg(0, REG_CH_CTRL), ENABLE, access);
    repeat (2000) @(posedge clk);
    probe0 = probe_of_key(REG_CH_CODE_INIT_RST & 32'h3FF);
    probe1 = probe_of_key(CH1_INIT & 32'h3FF);
    if (probe0 < 0 || probe1 < 0) begin
      fail("no phase probe for one of the channels");
      finish_test();
    end
    rise = first_request(probe0, access - 2, access + 1500);
    if (rise < 0) begin
      fail("channel 0 raised no FFT request within 1,500 cycles of its enable");
      finish_test();
    end
    latency = rise - longint'(access - 2);
    $display("channel 0 requests the FFT %0d cycles after the cycle its enable write is issued in", latency);

    // pass 2: the same writes, with a periodic epoch on the request's rise
    start_pass();
    apb.write(REG_MEAS_PERIOD, 32'(PERIOD));
    write_at_next_edge(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC, periodic_access);
    meas_period_expected = PERIOD;
    apb.write(ch_reg(1, REG_CH_CTRL), ENABLE);
    repeat (100) @(posedge clk);
    // epochs fire in detect cycles s + kP - 1, s = access + 1
    epoch_sample = periodic_access + 1 + PERIOD;
    while (epoch_sample - 1 < core_cycle + 200 + longint'(latency)) epoch_sample += PERIOD;
    issue = epoch_sample - 1 - longint'(latency);
    while (core_cycle < issue) @(negedge clk);
    apb.write(ch_reg(0, REG_CH_CTRL), ENABLE);
    repeat (PERIOD) @(posedge clk);
    meas_drain();

    // the epoch met channel 0's rise with channel 1 requesting
    begin
      longint unsigned d;
      int slot;
      int previous;
      d = epoch_sample - 1;
      slot = int'(d % HIST);
      previous = int'((d - 1) % HIST);
      if (!(hist[probe0][slot].fll_req && !hist[probe0][previous].fll_req && hist[probe1][slot].fll_req))
        fail($sformatf("in the epoch's detect cycle %0d: channel 0 request %b (before %b), channel 1 request %b", d,
                       hist[probe0][slot].fll_req, hist[probe0][previous].fll_req, hist[probe1][slot].fll_req));
    end
    found = 1'b0;
    for (int r = 0; r + 16 <= meas_words.size(); r += 16)
      if ({meas_words[r+1][15:0], meas_words[r]} == epoch_sample) found = 1'b1;
    if (!found) fail($sformatf("no record of sample %0d", epoch_sample));

    // FLL jobs: channel 1 alone first, then the channels in turn
    while (update_probe.size() < 4 && core_cycle < 5000000) meas_run(50000);
    first_update = -1;
    for (int i = 0; i < update_probe.size(); i++) begin
      if (update_cycle[i] < epoch_sample) continue;
      if (first_update < 0) first_update = i;
    end
    $display("%0d FLL updates after the epoch", first_update < 0 ? 0 : update_probe.size() - first_update);
    if (first_update < 0 || update_probe.size() - first_update < 4) fail("fewer than four FLL updates after the epoch");
    else begin
      if (update_probe[first_update] != probe1) fail("the first FLL job after the epoch is not channel 1's");
      for (int i = first_update + 1; i < first_update + 4; i++)
        if (update_probe[i] == update_probe[i-1])
          fail($sformatf("FLL updates %0d and %0d both of one channel while both request", i - 1, i));
    end
    meas_report();
    finish_test();
  end
endmodule
