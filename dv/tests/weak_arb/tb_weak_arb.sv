// FFT job arbitration between both channels' FLL jobs and the weak search
`timescale 1ns / 1ps

module tb_weak_arb;
  import gb_weak_tb_pkg::*;

  localparam longint WATCHDOG = 4_000_000;
  localparam int WAIT_LIMIT = 1 << 20;
  localparam longint FLL_JOB_MAX = 100_000;
  localparam longint WEAK_JOB_MAX = 200_000;
  // A waiting weak search holds FLL grants back for at most 2^20 free cycles,
  // and the other channel's job comes on top.
  localparam longint FLL_WAIT_MAX = WAIT_LIMIT + FLL_JOB_MAX;
  // An abort of the weak search clears its waiting mark in the abort cycle,
  // so an FLL request waiting on the free memory is granted two cycles after
  // the abort rises.
  localparam longint ABORT_GRANT_MAX = 2;

  `include "gb_weak_bench.svh"

  // The FLL requests can be tied to the weak request so that all three rise
  // in one cycle, and held from then on.
  bit same_cycle_arm = 1'b0;
  wire [NCH-1:0] fll_req_pins = seq_fll_req | (same_cycle_arm && weak_req ? {NCH{1'b1}} : '0);
  always @(posedge clk) begin
    if (same_cycle_arm && weak_req) begin
      seq_fll_req <= {NCH{1'b1}};
      same_cycle_arm <= 1'b0;
    end
  end
  assign arb_fll_req = fll_req_pins;

  // Reference arbiter from the rules of the FFT engine's job arbiter, cycle by cycle
  localparam int HELD_NONE = 0;
  localparam int HELD_FLL = 1;
  localparam int HELD_WEAK = 2;
  int held = HELD_NONE;
  int held_chan = 0;
  bit waiting = 1'b0;
  int free_cycles = 0;
  int last_chan = NCH - 1;
  int grant_due_chan = -1;
  longint job_start = 0;
  int weak_bits_in_job = 0;
  int after_fll = 0;

  // what the run saw
  int fll_grants[NCH];
  int weak_grants = 0;
  int weak_refused = 0;
  int weak_jobs = 0;
  int order[$];
  longint longest_fll_wait[NCH];
  longint fll_wait_start[NCH];
  int bad_one_bit = 0;
  bit started = 1'b0;

  // rise of channel 1's abort and the first FLL grant after it, once armed
  bit abort_watch = 1'b0;
  longint abort_rise = -1;
  longint grant_after_abort = -1;
  bit abort_prev = 1'b0;
  always @(posedge clk) begin
    if (abort_watch && seq_abort[1] && !abort_prev) abort_rise = cycle;
    if (abort_watch && fft_fll_grant && abort_rise >= 0 && grant_after_abort < 0) grant_after_abort = cycle;
    abort_prev = seq_abort[1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held = HELD_NONE;
      started = 1'b0;
    end else begin
      automatic bit free = held == HELD_NONE;
      bit want_weak;
      automatic int chan = -1;
      started = 1'b1;

      // FLL grant decided in the last cycle
      if (grant_due_chan >= 0) begin
        if (!fft_fll_grant || int'(fft_grant_chan) != grant_due_chan)
          fail($sformatf("cycle %0d: FLL grant of channel %0d due, engine %b channel %0d", cycle, grant_due_chan,
                         fft_fll_grant, fft_grant_chan));
        held = HELD_FLL;
        held_chan = grant_due_chan;
        job_start = cycle;
        fll_grants[grant_due_chan]++;
        order.push_back(grant_due_chan);
        if (cycle - fll_wait_start[grant_due_chan] > longest_fll_wait[grant_due_chan])
          longest_fll_wait[grant_due_chan] = cycle - fll_wait_start[grant_due_chan];
        grant_due_chan = -1;
        free = 1'b0;
      end else if (fft_fll_grant) begin
        fail($sformatf("cycle %0d: FLL grant of channel %0d not due", cycle, fft_grant_chan));
      end

      // weak request: granted on a free memory, or as a continuation with no FLL request
      if (weak_req) begin
        want_weak = free || (held == HELD_WEAK && fll_req_pins == '0);
        if (fft_weak_grant !== want_weak)
          fail($sformatf("cycle %0d: weak request %s, expected %s (held %0d, FLL requests %b)", cycle,
                         fft_weak_grant ? "granted" : "refused", want_weak ? "granted" : "refused", held,
                         fll_req_pins));
        if (want_weak) begin
          if (held != HELD_WEAK) begin
            job_start = cycle;
            weak_bits_in_job = 0;
            weak_jobs++;
          end
          weak_bits_in_job++;
          weak_grants++;
          held = HELD_WEAK;
          waiting = 1'b0;
          free_cycles = 0;
        end else begin
          weak_refused++;
          if (held == HELD_FLL) waiting = 1'b1;
        end
      end else if (fft_weak_grant) begin
        fail($sformatf("cycle %0d: weak grant without a request", cycle));
      end

      // FLL decision on a free memory, round robin from the channel after the last grant
      if (free && !weak_req && !(waiting && free_cycles < WAIT_LIMIT)) begin
        for (int k = 1; k <= NCH; k++) begin
          automatic int c = (last_chan + k) % NCH;
          if (chan < 0 && fll_req_pins[c] && !seq_abort[c]) chan = c;
        end
        if (chan >= 0) begin
          grant_due_chan = chan;
          last_chan = chan;
        end
      end
      if (waiting && free) begin
        free_cycles++;
        if (free_cycles >= WAIT_LIMIT) begin
          waiting = 1'b0;
          fail($sformatf("cycle %0d: the waiting mark of the weak search needed the time-out", cycle));
        end
      end
      if (weak_release && !weak_req) begin
        waiting = 1'b0;
        free_cycles = 0;
      end

      // busy from the grant cycle through the release
      if (fft_busy !== (held != HELD_NONE))
        fail($sformatf("cycle %0d: busy %b with held %0d", cycle, fft_busy, held));

      // releases free the memory in the next cycle; every grant ends in time
      if (held == HELD_FLL && fqa_release) begin
        held = HELD_NONE;
        after_fll = 1;
      end else if (held == HELD_WEAK && weak_release && !(weak_req && fft_weak_grant)) begin
        if (after_fll && weak_bits_in_job != 1 && fll_req_pins != '0) bad_one_bit++;
        after_fll = 0;
        held = HELD_NONE;
      end
      if (held == HELD_FLL && cycle - job_start > FLL_JOB_MAX)
        fail($sformatf("cycle %0d: FLL job of channel %0d held %0d cycles", cycle, held_chan, cycle - job_start));
      if (held == HELD_WEAK && cycle - job_start > WEAK_JOB_MAX && fll_req_pins != '0)
        fail($sformatf("cycle %0d: weak job held %0d cycles while FLL jobs wait", cycle, cycle - job_start));

      // a request waits from its rise, or from the end of the channel's last job
      for (int c = 0; c < NCH; c++) begin
        if (!fll_req_pins[c] || (held == HELD_FLL && held_chan == c)) fll_wait_start[c] = cycle + 1;
      end
    end
  end

  initial begin
    bit seen;
    int grants0;
    int jobs0;
    int order_checked;

    for (int c = 0; c < NCH; c++) begin
      set_weak(c, 128, 4, 16'h0A00, 8, 0, 0, 0, 2046, 65535);
      chip_on[c] = 1'b0;
      fll_continuous[c] = 1'b1;
    end
    fll_hold = 60000;
    acc_check_on = 1'b1;
    mon_quiet = 1'b1;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // weak search of channel 1 in noise over several visits
    chips_start(1, 31, -60.0, -1.0, 0.0);
    seq_weak_req[1] <= 1'b1;

    // both FLL requests rise in the cycle of a weak bit start on a free memory
    while (mon_visits == 0) @(posedge clk);
    same_cycle_arm = 1'b1;
    while (same_cycle_arm) @(posedge clk);
    $display("cycle %0d: both FLL requests with the first weak request, weak grant %b", cycle, fft_weak_grant);
    if (weak_grants != 1) fail("the weak request on a free memory lost against the FLL requests");

    // all three continuous: FLL jobs alternate, a weak bit comes after every FLL job
    while (fll_grants[0] + fll_grants[1] < 6) @(posedge clk);

    // both FLL requests and a weak continuation in one cycle
    seq_fll_req <= '0;
    while (fll_active) @(posedge clk);
    while (!(held == HELD_WEAK)) @(posedge clk);
    grants0 = fll_grants[0] + fll_grants[1];
    same_cycle_arm = 1'b1;
    while (same_cycle_arm) @(posedge clk);
    if (fft_weak_grant) fail("weak continuation granted in the cycle of both FLL requests");
    while (fll_grants[0] + fll_grants[1] < grants0 + 4) @(posedge clk);
    seq_fll_req <= '0;
    while (fll_active) @(posedge clk);

    // the weak search alone again keeps the memory from bit to bit
    jobs0 = weak_jobs;
    grants0 = weak_grants;
    repeat (5 * 54700) @(posedge clk);
    if (weak_grants < grants0 + 3) fail($sformatf("weak search alone: %0d bits in five", weak_grants - grants0));
    abort_channel(1);
    repeat (200) @(posedge clk);
    if (held != HELD_NONE || fft_busy) fail("memory still held after the weak search's abort");

    // A bit refused during channel 0's FLL job, then the abort of the weak
    // search while channel 0's next FLL request waits on the free memory.
    seq_weak_req[1] <= 1'b1;
    grants0 = weak_grants;
    while (weak_grants == grants0) @(posedge clk);
    grants0 = weak_refused;
    seq_fll_req[0] <= 1'b1;
    while (!(fll_active && weak_refused > grants0)) @(posedge clk);
    while (fll_active) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!waiting || held != HELD_NONE || !fll_req_pins[0])
      fail($sformatf("no refused bit waiting on a free memory (waiting %b, held %0d)", waiting, held));
    order_checked = order.size();
    abort_watch = 1'b1;
    seq_weak_req[1] <= 1'b0;
    seq_abort[1] <= 1'b1;
    while (abort_rise < 0 || (grant_after_abort < 0 && cycle - abort_rise < 200000)) @(posedge clk);
    $display("cycle %0d: abort of the waiting weak search, FLL grant %0d cycles later", abort_rise,
             grant_after_abort < 0 ? -1 : grant_after_abort - abort_rise);
    if (grant_after_abort < 0 || grant_after_abort - abort_rise > ABORT_GRANT_MAX)
      fail($sformatf("FLL grant not within %0d cycles of the weak search's abort", ABORT_GRANT_MAX));
    while (!weak_abort_ack[1]) @(posedge clk);
    seq_abort[1] <= 1'b0;
    seq_fll_req[0] <= 1'b0;
    while (weak_abort_ack[1] || fll_active) @(posedge clk);

    $display("FLL grants %0d and %0d, order of the first %0d:", fll_grants[0], fll_grants[1], order.size());
    foreach (order[i]) $write(" %0d", order[i]);
    $display("");
    $display("weak: %0d jobs, %0d bits granted, %0d refused; longest FLL wait %0d and %0d cycles", weak_jobs,
             weak_grants, weak_refused, longest_fll_wait[0], longest_fll_wait[1]);
    $display("monitor: %0d stored, %0d skipped, %0d decisions, %0d cell checks", mon_stored, mon_skipped,
             mon_decisions, acc_checks);
    for (int i = 1; i < order_checked; i++)
      if (order[i] == order[i-1]) fail($sformatf("FLL grants %0d and %0d both to channel %0d", i - 1, i, order[i]));
    if (order.size() > 0 && order[0] != 0) fail("first FLL grant after reset not to channel 0");
    if (fll_grants[0] < 4 || fll_grants[1] < 4) fail("an FLL channel starved");
    for (int c = 0; c < NCH; c++)
      if (longest_fll_wait[c] > FLL_WAIT_MAX)
        fail($sformatf("channel %0d waited %0d cycles for an FLL grant", c, longest_fll_wait[c]));
    if (bad_one_bit != 0) fail($sformatf("%0d weak jobs after an FLL job held other than one bit", bad_one_bit));
    if (mon_stored < 6 || acc_checks < 6) fail("too few weak bits stored and checked");
    if (mon_late_requests != 0 || mon_late_code != 0)
      $display("deviations: %0d requests two cycles after the strobe, %0d visit code requests a cycle late",
               mon_late_requests, mon_late_code);
    if (errors == 0 && mon_errors == 0) $display("TEST PASSED");
    else $error("%0d errors, %0d from the monitor", errors, mon_errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
