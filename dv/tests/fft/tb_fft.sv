// FFT engine against the model, driven as the FLL client
`timescale 1ns/1ps

module tb_fft;

  import "DPI-C" function void gb_fft_vec_gen(input int kind, input int log2n, input int seed);
  import "DPI-C" function int gb_fft_vec_in(input int index);
  import "DPI-C" function int gb_fft_vec_run(input int log2n, input int scale_fixed, input int sched);
  import "DPI-C" function int gb_fft_vec_out(input int index);

  localparam int WATCHDOG = 4000000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg [1:0] seq_fll_req = 2'b00;
  reg [1:0] seq_abort = 2'b00;
  reg fqa_release = 1'b0;
  reg fqa_wr_valid = 1'b0;
  reg [13:0] fqa_wr_addr = 14'd0;
  reg [31:0] fqa_wr_data = 32'd0;
  reg fqa_start = 1'b0;
  reg [3:0] fqa_log2n = 4'd14;
  reg fqa_scale_fixed = 1'b0;
  reg [13:0] fqa_sched = 14'd0;
  reg fqa_rd_valid = 1'b0;
  reg [13:0] fqa_rd_addr = 14'd0;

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
  wire [1:0] fft_abort_ack;

  gb_fft #(.NCH(2), .WEAK_EN(1)) dut (
    .clk(clk), .rst_n(rst_n),
    .seq_fll_req(seq_fll_req), .weak_req(1'b0), .seq_abort(seq_abort),
    .fft_fll_grant(fft_fll_grant), .fft_grant_chan(fft_grant_chan),
    .fft_weak_grant(fft_weak_grant), .fft_busy(fft_busy),
    .fqa_release(fqa_release), .fqa_wr_valid(fqa_wr_valid), .fqa_wr_addr(fqa_wr_addr),
    .fqa_wr_data(fqa_wr_data), .fqa_start(fqa_start), .fqa_log2n(fqa_log2n),
    .fqa_scale_fixed(fqa_scale_fixed), .fqa_sched(fqa_sched),
    .fqa_rd_valid(fqa_rd_valid), .fqa_rd_addr(fqa_rd_addr),
    .weak_release(1'b0), .weak_wr_valid(1'b0), .weak_wr_addr(14'd0), .weak_wr_data(32'd0),
    .weak_start(1'b0), .weak_log2n(4'd7), .weak_base(14'd0), .weak_scale_fixed(1'b0),
    .weak_sched(14'd0), .weak_rd_valid(1'b0), .weak_rd_addr(14'd0),
    .fft_wr_ready(fft_wr_ready), .fft_done(fft_done), .fft_exponent(fft_exponent),
    .fft_rd_ready(fft_rd_ready), .fft_rd_data_valid(fft_rd_data_valid),
    .fft_rd_data(fft_rd_data), .fft_abort_ack(fft_abort_ack)
  );

  int errors = 0;
  int vectors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // read returns, checked against the expected queue
  int exp_q[$];
  int exp_addr_q[$];
  int read_errors_shown = 0;
  always @(posedge clk) begin
    if (fft_rd_data_valid) begin
      if (exp_q.size() == 0) begin
        $error("read data with no read outstanding");
        errors++;
      end else begin
        int want;
        int addr;
        want = exp_q.pop_front();
        addr = exp_addr_q.pop_front();
        if (fft_rd_data !== want[31:0]) begin
          errors++;
          if (read_errors_shown < 20) begin
            read_errors_shown++;
            $error("point %0d: got %08h want %08h", addr, fft_rd_data, want[31:0]);
          end
        end
      end
    end
  end

  // read latency: data exactly two cycles after acceptance
  reg [1:0] rd_pipe = 2'b00;
  always @(posedge clk) begin
    rd_pipe <= {rd_pipe[0], fqa_rd_valid & fft_rd_ready};
    if (rst_n && (fft_rd_data_valid !== rd_pipe[1])) begin
      $error("read data valid %b, expected %b", fft_rd_data_valid, rd_pipe[1]);
      errors++;
    end
    if (errors > 200) $fatal(1, "too many errors");
  end

  function automatic int bitrev(int x, int bits);
    int r = 0;
    for (int k = 0; k < bits; k++) r |= ((x >> k) & 1) << (bits - 1 - k);
    return r;
  endfunction

  task automatic grant(input int chan);
    int waited = 0;
    seq_fll_req[chan] <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "no grant for channel %0d in 1000 cycles", chan);
    end while (!(fft_fll_grant && fft_grant_chan == chan[0]));
    seq_fll_req[chan] <= 1'b0;
  endtask

  task automatic release_job();
    fqa_release <= 1'b1;
    @(posedge clk);
    fqa_release <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (fft_busy) begin
      $error("engine still busy after release");
      errors++;
    end
  endtask

  task automatic write_points(input int log2n, input int gaps);
    int n = 1 << log2n;
    int k = 0;
    fqa_log2n <= log2n[3:0];
    while (k < n) begin
      if (gaps && ($urandom_range(0, 7) == 0)) begin
        fqa_wr_valid <= 1'b0;
        @(posedge clk);
      end else begin
        fqa_wr_valid <= 1'b1;
        fqa_wr_addr <= k[13:0];
        fqa_wr_data <= gb_fft_vec_in(k);
        @(posedge clk);
        if (fft_wr_ready) k++;
      end
    end
    fqa_wr_valid <= 1'b0;
  endtask

  task automatic read_points(input int count, input bit stored_order, input int log2n, input bit use_input);
    int k = 0;
    while (k < count) begin
      int addr;
      addr = stored_order ? bitrev(k, log2n) : k;
      fqa_rd_valid <= 1'b1;
      fqa_rd_addr <= addr[13:0];
      @(posedge clk);
      if (fft_rd_ready) begin
        exp_q.push_back(use_input ? gb_fft_vec_in(k) : gb_fft_vec_out(addr));
        exp_addr_q.push_back(addr);
        k++;
      end
    end
    fqa_rd_valid <= 1'b0;
    while (exp_q.size() != 0) @(posedge clk);
  endtask

  task automatic run_vector(input int chan, input int kind, input int log2n, input int fixed, input int sched,
                            input int seed, input bit check_storage);
    int n = 1 << log2n;
    int want_exp;
    int want_cycles;
    longint t0;
    want_cycles = 2 + n / 2 + (log2n - 1) * n + 4 * log2n;
    gb_fft_vec_gen(kind, log2n, seed);
    want_exp = gb_fft_vec_run(log2n, fixed, sched);
    grant(chan);
    write_points(log2n, 1);

    // stored placement is bit reversed within the transform
    if (check_storage) read_points(n, 1'b1, log2n, 1'b1);

    fqa_start <= 1'b1;
    fqa_scale_fixed <= fixed[0];
    fqa_sched <= sched[13:0];
    do @(posedge clk); while (!fft_wr_ready);
    t0 = cycle;
    fqa_start <= 1'b0;
    do begin
      @(posedge clk);
      if (cycle - t0 > 2 * want_cycles + 100) $fatal(1, "size %0d: no done", n);
    end while (!fft_done);
    if (cycle - t0 != want_cycles) begin
      $error("size %0d: start to done %0d cycles, specified %0d", n, cycle - t0, want_cycles);
      errors++;
    end
    if (fft_exponent !== want_exp[4:0]) begin
      $error("size %0d kind %0d fixed %0d: exponent %0d, model %0d", n, kind, fixed, fft_exponent, want_exp);
      errors++;
    end
    @(posedge clk);
    read_points(n, 1'b0, log2n, 1'b0);
    release_job();
    vectors++;
    $display("size %5d kind %0d fixed %0d sched %04h exponent %0d errors so far %0d", n, kind, fixed, sched, want_exp, errors);
  endtask

  // a write and a read in one cycle: the write wins and the read waits
  task automatic collision_check();
    int pending;
    gb_fft_vec_gen(0, 7, 9);
    grant(0);
    write_points(7, 0);
    fqa_wr_valid <= 1'b1;
    fqa_wr_addr <= 14'd0;
    fqa_wr_data <= 32'h1234_5678;
    fqa_rd_valid <= 1'b1;
    fqa_rd_addr <= 14'd0;
    #1;
    @(posedge clk);
    if (!fft_wr_ready || fft_rd_ready) begin
      $error("write and read together: wr_ready %b rd_ready %b", fft_wr_ready, fft_rd_ready);
      errors++;
    end
    fqa_wr_valid <= 1'b0;
    fqa_rd_valid <= 1'b0;
    @(posedge clk);
    pending = exp_q.size();
    exp_q.push_back(32'h1234_5678);
    exp_addr_q.push_back(0);
    fqa_rd_valid <= 1'b1;
    do @(posedge clk); while (!fft_rd_ready);
    fqa_rd_valid <= 1'b0;
    while (exp_q.size() != pending) @(posedge clk);
    release_job();
  endtask

  localparam int ALL = 14'h3FFF;
  localparam int PARTIAL = 14'h3FF8;

  initial begin
    int seed;
    seed = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    collision_check();

    // every kind in both modes for the smaller sizes
    for (int log2n = 7; log2n <= 10; log2n++) begin
      for (int kind = 0; kind < 4; kind++) begin
        run_vector(log2n & 1, kind, log2n, 0, 0, seed++, log2n == 7 && kind == 1);
        run_vector((log2n + 1) & 1, kind, log2n, 1, ALL, seed++, 1'b0);
      end
      run_vector(0, 4, log2n, 1, PARTIAL, seed++, 1'b0);
      run_vector(1, 5, log2n, 1, PARTIAL, seed++, 1'b0);
    end

    // a few vectors for the larger sizes
    for (int log2n = 11; log2n <= 12; log2n++) begin
      run_vector(0, 0, log2n, 0, 0, seed++, 1'b0);
      run_vector(1, 2, log2n, 1, ALL, seed++, 1'b0);
      run_vector(0, 3, log2n, 0, 0, seed++, 1'b0);
      run_vector(1, 4, log2n, 1, PARTIAL, seed++, 1'b0);
    end
    run_vector(0, 1, 13, 0, 0, seed++, 1'b0);
    run_vector(1, 5, 13, 1, PARTIAL, seed++, 1'b0);
    run_vector(0, 2, 14, 0, 0, seed++, 1'b0);
    run_vector(1, 1, 14, 1, ALL, seed++, 1'b0);

    $display("%0d vectors, %0d errors, %0d cycles", vectors, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
