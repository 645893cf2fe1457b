// FFT job arbiter
`timescale 1ns/1ps

module tb_fft_arb;

  import "DPI-C" function void arb_vec_gen(input int seed);
  import "DPI-C" function int arb_vec_in(input int index);
  import "DPI-C" function void arb_vec_run(input int sched);
  import "DPI-C" function int arb_vec_out(input int index);

  localparam int NCH = 2;
  localparam int WATCHDOG = 10_000_000;
  localparam int BIT_CYCLES = 3000;
  localparam int WAIT_LIMIT = 1 << 20;
  localparam int JOB_BOUND = 4;
  localparam int HOLD_LIMIT = 1 << 20;
  localparam int WEAK_HOLD_LIMIT = 1 << 22;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  reg [NCH-1:0] seq_fll_req = '0;
  reg [NCH-1:0] seq_abort = '0;
  reg weak_req = 1'b0;
  reg fqa_release = 1'b0;
  reg fqa_wr_valid = 1'b0;
  reg [13:0] fqa_wr_addr = '0;
  reg [31:0] fqa_wr_data = '0;
  reg fqa_start = 1'b0;
  reg fqa_rd_valid = 1'b0;
  reg weak_release = 1'b0;
  reg weak_wr_valid = 1'b0;
  reg [13:0] weak_wr_addr = '0;
  reg [31:0] weak_wr_data = '0;
  reg weak_start = 1'b0;
  reg [13:0] weak_base = '0;
  reg weak_rd_valid = 1'b0;
  reg [13:0] weak_rd_addr = '0;

  wire fft_fll_grant;
  wire [0:0] fft_grant_chan;
  wire fft_weak_grant;
  wire fft_busy;
  wire fft_wr_ready;
  wire fft_done;
  wire [4:0] fft_exponent;
  wire fft_rd_ready;
  wire fft_rd_data_valid;
  wire [31:0] fft_rd_data;
  wire [NCH-1:0] fft_abort_ack;

  gb_fft #(
      .NCH(NCH),
      .WEAK_EN(1)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(weak_req),
      .seq_abort(seq_abort),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_weak_grant(fft_weak_grant),
      .fft_busy(fft_busy),
      .fqa_release(fqa_release),
      .fqa_wr_valid(fqa_wr_valid),
      .fqa_wr_addr(fqa_wr_addr),
      .fqa_wr_data(fqa_wr_data),
      .fqa_start(fqa_start),
      .fqa_log2n(4'd7),
      .fqa_scale_fixed(1'b0),
      .fqa_sched(14'd0),
      .fqa_rd_valid(fqa_rd_valid),
      .fqa_rd_addr(14'd0),
      .weak_release(weak_release),
      .weak_wr_valid(weak_wr_valid),
      .weak_wr_addr(weak_wr_addr),
      .weak_wr_data(weak_wr_data),
      .weak_start(weak_start),
      .weak_log2n(4'd7),
      .weak_base(weak_base),
      .weak_scale_fixed(1'b1),
      .weak_sched(14'h007f),
      .weak_rd_valid(weak_rd_valid),
      .weak_rd_addr(weak_rd_addr),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fft_abort_ack(fft_abort_ack)
  );

  // FLL client: 128 points, one transform, release
  int fll_grants[NCH];
  int fll_done_jobs[NCH];
  int grant_log[$];
  int fll_abort_mid = -1;
  reg fll_active = 1'b0;
  int fll_chan = 0;

  task automatic fll_job(input int chan);
    int n;
    n = 0;
    while (n < 128) begin
      fqa_wr_valid <= 1'b1;
      fqa_wr_addr <= 14'(n);
      fqa_wr_data <= {16'(1000 * (chan + 1)), 16'(n)};
      @(posedge clk);
      if (seq_abort[chan]) begin
        fqa_wr_valid <= 1'b0;
        return;
      end
      if (fft_wr_ready) n++;
      if (fll_abort_mid == chan && n == 50) begin
        fqa_wr_valid <= 1'b0;
        return;
      end
    end
    fqa_wr_valid <= 1'b0;
    fqa_start <= 1'b1;
    @(posedge clk);
    fqa_start <= 1'b0;
    while (!fft_done) @(posedge clk);
    // hold the memory past a bit start, as a 16,384-point job would
    repeat (BIT_CYCLES + 500) @(posedge clk);
    fqa_release <= 1'b1;
    @(posedge clk);
    fqa_release <= 1'b0;
    fll_done_jobs[chan]++;
  endtask

  always @(posedge clk) begin
    if (fft_fll_grant) begin
      if (fll_active) begin
        $error("FLL grant while an FLL job runs");
        errors++;
      end
      fll_grants[fft_grant_chan]++;
      grant_log.push_back(int'(fft_grant_chan));
      fll_chan = int'(fft_grant_chan);
      fork
        begin
          fll_active = 1'b1;
          fll_job(fll_chan);
          fll_active = 1'b0;
        end
      join_none
    end
  end

  reg fll_held = 1'b0;

  // weak-search client: a request at every bit start, one 128-point job per granted bit
  reg weak_on = 1'b0;
  reg weak_owns = 1'b0;
  reg weak_busy_job = 1'b0;
  int weak_bit = 0;
  int weak_grants = 0;
  int weak_refused = 0;
  int weak_checked = 0;

  task automatic weak_job(input int bit_index);
    int base;
    int k;
    int got;
    base = (bit_index % 128) * 128;
    arb_vec_gen(100 + bit_index);
    arb_vec_run(14'h007f);
    weak_base <= 14'(base);
    for (k = 0; k < 128; k++) begin
      weak_wr_valid <= 1'b1;
      weak_wr_addr <= 14'(base + k);
      weak_wr_data <= 32'(arb_vec_in(k));
      @(posedge clk);
      while (!fft_wr_ready) @(posedge clk);
    end
    weak_wr_valid <= 1'b0;
    weak_start <= 1'b1;
    @(posedge clk);
    weak_start <= 1'b0;
    while (!fft_done) @(posedge clk);
    got = 0;
    fork
      begin
        for (int r = 0; r < 128; r++) begin
          weak_rd_valid <= 1'b1;
          weak_rd_addr <= 14'(base + r);
          @(posedge clk);
        end
        weak_rd_valid <= 1'b0;
      end
      begin
        while (got < 128) begin
          @(posedge clk);
          if (fft_rd_data_valid) begin
            if (fft_rd_data != 32'(arb_vec_out(got))) begin
              $error("weak bit %0d bin %0d: %h, model %h", bit_index, got, fft_rd_data,
                     32'(arb_vec_out(got)));
              errors++;
            end
            got++;
          end
        end
      end
    join
    weak_checked++;
  endtask

  reg fll_with_weak = 1'b0;

  // An eager weak search asks in the cycle after each of its releases, and
  // one bit after a refusal.
  reg weak_eager = 1'b0;
  longint eager_next = -1;

  always @(posedge clk) begin
    if (weak_eager) begin
      if (weak_release || cycle == eager_next) weak_bit++;
      weak_req <= weak_release || cycle == eager_next;
    end else if (weak_on && (cycle % BIT_CYCLES) == 0) begin
      weak_bit++;
      weak_req <= 1'b1;
      if (fll_with_weak) begin
        seq_fll_req[0] <= 1'b1;
        fll_with_weak <= 1'b0;
      end
    end else begin
      weak_req <= 1'b0;
    end
  end

  // A stopped weak search releases without a job, which clears its mark.
  reg weak_stop = 1'b0;
  longint stop_release_cycle = -1;
  longint grant_after_stop = -1;

  always @(posedge clk) begin
    if (weak_release && !weak_owns) begin
      stop_release_cycle = cycle;
      grant_after_stop = -1;
    end
    if (fft_fll_grant && stop_release_cycle >= 0 && grant_after_stop < 0) grant_after_stop = cycle;
  end

  always @(posedge clk) begin
    weak_release <= weak_stop && !weak_owns;
    if (!weak_on && weak_owns && !weak_busy_job && !weak_req) begin
      weak_release <= 1'b1;
      weak_owns <= 1'b0;
    end
    if (weak_req) begin
      if (fft_weak_grant) begin
        weak_grants++;
        weak_owns <= 1'b1;
        if (weak_busy_job) begin
          $error("weak job still running at a bit start");
          errors++;
        end
        fork
          begin
            weak_busy_job = 1'b1;
            weak_job(weak_bit);
            weak_busy_job = 1'b0;
          end
        join_none
      end else begin
        weak_refused++;
        if (weak_eager) eager_next <= cycle + BIT_CYCLES;
        if (weak_owns) begin
          weak_release <= 1'b1;
          weak_owns <= 1'b0;
        end
      end
    end
  end

  // same-cycle meeting
  reg same_seen = 1'b0;
  reg same_weak_won = 1'b0;

  always @(posedge clk) begin
    if (weak_req && seq_fll_req[0] && !weak_owns && !same_seen && !fll_held) begin
      same_seen <= 1'b1;
      same_weak_won <= fft_weak_grant;
    end
  end

  // DR-1 rules seen from outside
  reg weak_waiting = 1'b0;
  longint wait_free_cycles = 0;

  always @(posedge clk) begin
    if (fft_fll_grant) fll_held <= 1'b1;
    if (fqa_release || (fll_held && seq_abort[fll_chan])) fll_held <= 1'b0;
    if (weak_req && fft_weak_grant) begin
      weak_waiting <= 1'b0;
    end else if (weak_req && fll_held) begin
      weak_waiting <= 1'b1;
    end else if (weak_release) begin
      weak_waiting <= 1'b0;
    end
    if (weak_waiting && !fft_busy) wait_free_cycles <= wait_free_cycles + 1;
    else if (!weak_waiting) wait_free_cycles <= 0;
    if (fft_fll_grant && weak_waiting && wait_free_cycles < WAIT_LIMIT) begin
      $error("FLL grant while the weak search waits");
      errors++;
    end
    if (fft_weak_grant && fll_held) begin
      $error("weak grant during an FLL job");
      errors++;
    end
  end

  // FLL grant bound: at most JOB_BOUND jobs, the one in progress included,
  // hold the engine while a channel waits
  bit fll_waiting[NCH];
  int fll_wait_jobs[NCH];
  int fll_worst_jobs = 0;

  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      if (fft_fll_grant && fft_grant_chan == c) begin
        if (fll_waiting[c] && fll_wait_jobs[c] > JOB_BOUND) begin
          $error("channel %0d granted after %0d jobs", c, fll_wait_jobs[c]);
          errors++;
        end
        if (fll_waiting[c] && fll_wait_jobs[c] > fll_worst_jobs) fll_worst_jobs = fll_wait_jobs[c];
        fll_waiting[c] = 1'b0;
      end else if (!seq_fll_req[c] || seq_abort[c]) begin
        fll_waiting[c] = 1'b0;
      end else if (!fll_waiting[c]) begin
        fll_waiting[c] = 1'b1;
        fll_wait_jobs[c] = fft_busy ? 1 : 0;
      end else if (fft_fll_grant || (weak_req && fft_weak_grant && !weak_owns)) begin
        fll_wait_jobs[c]++;
      end
    end
  end

  // An FLL request that waited through a weak job's release is granted two
  // cycles after it, whatever the weak search asks in the cycle between.
  longint yield_release = -1;
  int yields_seen = 0;
  int eager_fll_grants = 0;

  always @(posedge clk) begin
    if (weak_eager && weak_release && |(seq_fll_req & ~seq_abort)) yield_release <= cycle;
    if (weak_eager && yield_release >= 0 && cycle == yield_release + 1 && weak_req && !fft_weak_grant)
      yields_seen++;
    if (weak_eager && yield_release >= 0 && cycle == yield_release + 2) begin
      if (!fft_fll_grant) begin
        $error("no FLL grant two cycles after the weak release at cycle %0d", yield_release);
        errors++;
      end
    end
    if (weak_eager && fft_fll_grant) eager_fll_grants++;
  end

  task automatic expect_order(input int first, input int count);
    for (int g = 0; g < count; g++) begin
      if (grant_log[g] != (first + g) % NCH) begin
        $error("grant %0d went to channel %0d", g, grant_log[g]);
        errors++;
      end
    end
  endtask

  initial begin
    int start_grants;
    longint t0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // both channels in the same cycle: channel 0 first, then alternate
    seq_fll_req <= 2'b11;
    while (grant_log.size() < 4) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);
    expect_order(0, 4);
    $display("round robin: %0d %0d %0d %0d", grant_log[0], grant_log[1], grant_log[2], grant_log[3]);

    // same cycle as a weak request on a free memory: the weak search wins
    start_grants = grant_log.size();
    fll_with_weak <= 1'b1;
    weak_on <= 1'b1;
    while (!seq_fll_req[0]) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!same_seen || !same_weak_won) begin
      $error("weak request on a free memory, same cycle as an FLL request: seen %b won %b", same_seen,
             same_weak_won);
      errors++;
    end
    if (grant_log.size() != start_grants) begin
      $error("FLL grant next to a weak grant");
      errors++;
    end

    // both kinds continuous: jobs alternate, weak bits stay clean
    seq_fll_req <= 2'b11;
    while (weak_checked < 6 || grant_log.size() < start_grants + 6) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);
    $display("continuous: %0d weak grants, %0d refused, %0d FLL grants", weak_grants, weak_refused,
             grant_log.size() - start_grants);

    // weak search alone keeps the memory from bit to bit
    start_grants = weak_grants;
    repeat (4 * BIT_CYCLES) @(posedge clk);
    if (weak_grants < start_grants + 3 || !fft_busy) begin
      $error("weak search alone did not keep its grants");
      errors++;
    end
    weak_on <= 1'b0;
    repeat (BIT_CYCLES) @(posedge clk);
    if (fft_busy) begin
      $error("memory still held after the weak search stopped");
      errors++;
    end

    // eager weak search with both channels waiting: every FLL request is
    // granted within the job bound and right after the weak release
    start_grants = grant_log.size();
    t0 = cycle;
    eager_next <= cycle + 2;
    weak_eager <= 1'b1;
    seq_fll_req <= 2'b11;
    while (eager_fll_grants < 6 && cycle - t0 < 200000) @(posedge clk);
    if (eager_fll_grants < 6) begin
      $error("eager weak search: %0d FLL grants in %0d cycles", eager_fll_grants, cycle - t0);
      errors++;
    end
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);
    while (weak_owns || weak_busy_job || weak_req) @(posedge clk);
    weak_eager <= 1'b0;
    eager_next <= -1;
    @(posedge clk);
    weak_stop <= 1'b1;
    @(posedge clk);
    weak_stop <= 1'b0;
    repeat (5) @(posedge clk);
    $display("eager weak search: %0d FLL grants, %0d weak requests yielded, worst wait %0d jobs, %0d cycles",
             eager_fll_grants, yields_seen, fll_worst_jobs, cycle - t0);
    if (yields_seen < 3) begin
      $error("eager weak search: only %0d requests in the cycle after a release met a waiting FLL request",
             yields_seen);
      errors++;
    end
    if (fft_busy || weak_waiting) begin
      $error("eager weak search left the memory held or the weak search waiting");
      errors++;
    end

    // abort of the owner in the middle of its writes, and of a channel without a job
    fll_abort_mid = 0;
    seq_fll_req <= 2'b01;
    while (!fll_active) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);
    seq_abort <= 2'b10;
    @(posedge clk);
    @(posedge clk);
    if (fft_abort_ack != 2'b10 || !fft_busy) begin
      $error("abort of channel 1 without a job: ack %b busy %b", fft_abort_ack, fft_busy);
      errors++;
    end
    seq_abort <= 2'b01;
    @(posedge clk);
    @(posedge clk);
    if (fft_abort_ack != 2'b01 || fft_busy) begin
      $error("abort of the owner: ack %b busy %b", fft_abort_ack, fft_busy);
      errors++;
    end
    repeat (2000) begin
      @(posedge clk);
      if (fft_done) begin
        $error("done after abort");
        errors++;
      end
    end
    seq_abort <= 2'b00;
    fll_abort_mid = -1;
    repeat (3) @(posedge clk);
    start_grants = grant_log.size();
    seq_fll_req <= 2'b10;
    while (grant_log.size() == start_grants) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);

    // weak search refused once and then silent: FLL waits 2^20 free cycles
    weak_on <= 1'b1;
    seq_fll_req <= 2'b01;
    while (weak_refused == 0 || !weak_waiting) @(posedge clk);
    weak_on <= 1'b0;
    while (fll_active) @(posedge clk);
    t0 = cycle;
    start_grants = grant_log.size();
    while (grant_log.size() == start_grants) @(posedge clk);
    seq_fll_req <= 2'b00;
    $display("FLL grant after %0d cycles of a silent waiting weak search", cycle - t0);
    if (cycle - t0 < WAIT_LIMIT || cycle - t0 > WAIT_LIMIT + 10) begin
      $error("wait limit: %0d cycles", cycle - t0);
      errors++;
    end
    while (fll_active) @(posedge clk);

    // weak search refused once and then stopped: the release it sends without
    // a job clears the mark, and the waiting FLL request is granted two
    // cycles after it
    start_grants = weak_refused;
    weak_on <= 1'b1;
    seq_fll_req <= 2'b01;
    while (weak_refused == start_grants || !weak_waiting) @(posedge clk);
    weak_on <= 1'b0;
    while (fll_active) @(posedge clk);
    repeat (20) @(posedge clk);
    start_grants = grant_log.size();
    if (!weak_waiting || fll_held) begin
      $error("no waiting mark on a free memory before the stop");
      errors++;
    end
    t0 = cycle;
    weak_stop <= 1'b1;
    @(posedge clk);
    weak_stop <= 1'b0;
    while (grant_log.size() == start_grants && cycle - t0 < 64'd4000000) @(posedge clk);
    @(posedge clk);
    seq_fll_req <= 2'b00;
    $display("FLL grant %0d cycles after the release of a stopped weak search", grant_after_stop - stop_release_cycle);
    if (grant_after_stop < 0 || grant_after_stop - stop_release_cycle != 2) begin
      $error("FLL grant not two cycles after the stopped weak search's release");
      errors++;
    end
    while (fll_active) @(posedge clk);

    // An engine run flag set while the memory is free is an illegal state. It
    // is flagged for one cycle with a fault of both channels, because no job
    // names an owner, and the next FLL job runs as before.
    repeat (10) @(posedge clk);
    start_grants = fll_done_jobs[0];
    @(negedge clk);
    u_fft.eng_run = 1'b1;
    #1;
    if (!u_fft.fft_illegal || u_fft.fft_fault != 2'b11) begin
      $error("engine run upset: illegal %b fault %b", u_fft.fft_illegal, u_fft.fft_fault);
      errors++;
    end
    @(negedge clk);
    if (u_fft.fft_illegal || u_fft.eng_run || u_fft.fft_fault != 2'b00 || fft_busy) begin
      $error("engine run upset not cleared: illegal %b run %b fault %b busy %b", u_fft.fft_illegal,
             u_fft.eng_run, u_fft.fft_fault, fft_busy);
      errors++;
    end
    @(posedge clk);
    seq_fll_req <= 2'b01;
    while (fll_done_jobs[0] == start_grants) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);
    $display("FLL job done after an engine run upset");

    // The run flag set while an FLL job captures would stop the engine
    // taking writes for ever. It is illegal with nothing issued or in the
    // pipeline, and the job's channel alone is faulted.
    repeat (10) @(posedge clk);
    while (fll_active || fft_busy) @(posedge clk);
    start_grants = fll_done_jobs[1];
    seq_fll_req <= 2'b10;
    while (!fll_active) @(posedge clk);
    seq_fll_req <= 2'b00;
    repeat (40) @(posedge clk);
    @(negedge clk);
    u_fft.eng_run = 1'b1;
    #1;
    if (!u_fft.fft_illegal || u_fft.fft_fault != 2'b10) begin
      $error("engine run upset in a capture: illegal %b fault %b, owner %b channel %0d", u_fft.fft_illegal,
             u_fft.fft_fault, u_fft.arb_own_fll, u_fft.fft_grant_chan);
      errors++;
    end
    seq_abort <= 2'b10;
    while (fll_active) @(posedge clk);
    repeat (3) @(posedge clk);
    seq_abort <= 2'b00;
    if (fft_busy || u_fft.eng_run) begin
      $error("engine run upset in a capture not cleared: busy %b run %b", fft_busy, u_fft.eng_run);
      errors++;
    end
    repeat (3) @(posedge clk);
    seq_fll_req <= 2'b10;
    while (fll_done_jobs[1] == start_grants) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);
    $display("FLL job done after an engine run upset in a capture");

    // An FLL owner set by an upset on a free engine has no client to release
    // it. The hold limit of 2^20 cycles ends it as an illegal state, with a
    // fault of the channel it names, and the waiting request is granted.
    repeat (10) @(posedge clk);
    while (fll_active || fft_busy) @(posedge clk);
    start_grants = grant_log.size();
    @(negedge clk);
    u_fft.u_arb.arb_own_fll = 1'b1;
    t0 = cycle;
    seq_fll_req <= 2'b01;
    while (!u_fft.fft_illegal && cycle - t0 < 64'd1200000) @(negedge clk);
    $display("phantom FLL owner of channel %0d ended after %0d cycles, fault %b", u_fft.fft_grant_chan, cycle - t0,
             u_fft.fft_fault);
    if (!u_fft.fft_illegal || cycle - t0 < HOLD_LIMIT - 2 || cycle - t0 > HOLD_LIMIT + 2 ||
        u_fft.fft_fault != 2'(1 << u_fft.fft_grant_chan)) begin
      $error("phantom FLL owner: illegal %b after %0d cycles, fault %b", u_fft.fft_illegal, cycle - t0,
             u_fft.fft_fault);
      errors++;
    end
    while (grant_log.size() == start_grants) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);

    // A weak owner set by an upset is never released by the idle weak
    // search. It is illegal once an FLL request has waited 2^22 cycles for
    // it, and every channel is faulted because no channel can be named.
    repeat (10) @(posedge clk);
    while (fll_active || fft_busy) @(posedge clk);
    start_grants = grant_log.size();
    @(negedge clk);
    u_fft.u_arb.arb_own_weak = 1'b1;
    t0 = cycle;
    seq_fll_req <= 2'b10;
    while (!u_fft.fft_illegal && cycle - t0 < 64'd4500000) @(negedge clk);
    $display("phantom weak owner ended after %0d cycles, fault %b", cycle - t0, u_fft.fft_fault);
    if (!u_fft.fft_illegal || cycle - t0 < WEAK_HOLD_LIMIT - 2 || cycle - t0 > WEAK_HOLD_LIMIT + 3 ||
        u_fft.fft_fault != 2'b11) begin
      $error("phantom weak owner: illegal %b after %0d cycles, fault %b", u_fft.fft_illegal, cycle - t0,
             u_fft.fft_fault);
      errors++;
    end
    while (grant_log.size() == start_grants) @(posedge clk);
    seq_fll_req <= 2'b00;
    while (fll_active) @(posedge clk);

    $display("FLL jobs done %0d %0d, weak bits checked %0d", fll_done_jobs[0], fll_done_jobs[1], weak_checked);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
