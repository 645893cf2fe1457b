// Quick FFT engine test: a few sizes against the model and a double-precision DFT
`timescale 1ns/1ps

module tb_fft_smoke;

  import "DPI-C" function void smoke_gen(input int log2n, input int seed);
  import "DPI-C" function int smoke_in(input int n);
  import "DPI-C" function void smoke_out(input int k, input int point);
  import "DPI-C" function int smoke_model_out(input int k, input int scale_fixed, input int sched);
  import "DPI-C" function int smoke_check(input int log2n, input int scale_fixed, input int sched,
                                          input int exponent);

  localparam int WATCHDOG = 400_000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  reg seq_fll_req = 1'b0;
  reg fqa_release = 1'b0;
  reg fqa_wr_valid = 1'b0;
  reg [13:0] fqa_wr_addr = '0;
  reg [31:0] fqa_wr_data = '0;
  reg fqa_start = 1'b0;
  reg [3:0] fqa_log2n = 4'd7;
  reg fqa_scale_fixed = 1'b0;
  reg [13:0] fqa_sched = '0;
  reg fqa_rd_valid = 1'b0;
  reg [13:0] fqa_rd_addr = '0;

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
  wire [0:0] fft_abort_ack;

  gb_fft #(
      .NCH(1),
      .WEAK_EN(0)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(1'b0),
      .seq_abort(1'b0),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_weak_grant(fft_weak_grant),
      .fft_busy(fft_busy),
      .fqa_release(fqa_release),
      .fqa_wr_valid(fqa_wr_valid),
      .fqa_wr_addr(fqa_wr_addr),
      .fqa_wr_data(fqa_wr_data),
      .fqa_start(fqa_start),
      .fqa_log2n(fqa_log2n),
      .fqa_scale_fixed(fqa_scale_fixed),
      .fqa_sched(fqa_sched),
      .fqa_rd_valid(fqa_rd_valid),
      .fqa_rd_addr(fqa_rd_addr),
      .weak_release(1'b0),
      .weak_wr_valid(1'b0),
      .weak_wr_addr(14'd0),
      .weak_wr_data(32'd0),
      .weak_start(1'b0),
      .weak_log2n(4'd7),
      .weak_base(14'd0),
      .weak_scale_fixed(1'b0),
      .weak_sched(14'd0),
      .weak_rd_valid(1'b0),
      .weak_rd_addr(14'd0),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fft_abort_ack(fft_abort_ack)
  );

  task automatic one_size(input int log2n, input bit fixed, input int sched, input int seed);
    int size;
    int got;
    int cycles;
    size = 1 << log2n;
    smoke_gen(log2n, seed);
    seq_fll_req <= 1'b1;
    while (!fft_fll_grant) @(posedge clk);
    seq_fll_req <= 1'b0;
    fqa_log2n <= 4'(log2n);
    fqa_scale_fixed <= fixed;
    fqa_sched <= 14'(sched);
    for (int n = 0; n < size; n++) begin
      fqa_wr_valid <= 1'b1;
      fqa_wr_addr <= 14'(n);
      fqa_wr_data <= 32'(smoke_in(n));
      @(posedge clk);
    end
    fqa_wr_valid <= 1'b0;
    fqa_start <= 1'b1;
    @(posedge clk);
    fqa_start <= 1'b0;
    cycles = 0;
    while (!fft_done) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles != 2 + size / 2 + (log2n - 1) * size + 4 * log2n) begin
      $error("size %0d: %0d cycles from start to done", size, cycles);
      errors++;
    end
    got = 0;
    fork
      begin
        for (int k = 0; k < size; k++) begin
          fqa_rd_valid <= 1'b1;
          fqa_rd_addr <= 14'(k);
          @(posedge clk);
        end
        fqa_rd_valid <= 1'b0;
      end
      begin
        while (got < size) begin
          @(posedge clk);
          if (fft_rd_data_valid) begin
            smoke_out(got, int'(fft_rd_data));
            if (fft_rd_data != 32'(smoke_model_out(got, int'(fixed), sched))) begin
              if (errors < 10) $error("size %0d bin %0d: %h, model %h", size, got, fft_rd_data,
                                      32'(smoke_model_out(got, int'(fixed), sched)));
              errors++;
            end
            got++;
          end
        end
      end
    join
    fqa_release <= 1'b1;
    @(posedge clk);
    fqa_release <= 1'b0;
    if (smoke_check(log2n, int'(fixed), sched, int'(fft_exponent)) != 0) begin
      $error("size %0d: outside the error bound", size);
      errors++;
    end
    $display("size %0d: %0d cycles", size, cycles);
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    one_size(7, 1'b0, 0, 1);
    one_size(7, 1'b1, 14'h007f, 2);
    one_size(9, 1'b0, 0, 3);
    one_size(11, 1'b1, 14'h07fe, 4);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
