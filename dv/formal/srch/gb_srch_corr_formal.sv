// Segment sums and |T|^2/4 of the search correlator against the direct sums
module gb_srch_corr_formal #(
    parameter NLOG2 = 6
) (
    input logic clk,
    input logic rst_n,
    input logic srch_clear,
    input logic srch_code_shift,
    input logic srch_code_bit,
    input logic srch_chip_valid,
    input logic [3:0] srch_chip_i,
    input logic [3:0] srch_chip_q,
    input logic srch_run_start
);

  localparam SEGMENTS = 1 << NLOG2;
  localparam M = 256 / SEGMENTS;
  localparam Q_W = 23;

  logic [13:0] srch_amag;
  logic srch_run_busy;
  logic srch_row_read;
  logic srch_q_valid;
  logic [6:0] srch_q_seg;
  logic [1:0] srch_q_count;
  logic [68:0] srch_q_sum;

  gb_srch_corr u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .srch_clear(srch_clear),
      .srch_nlog2(3'(NLOG2)),
      .srch_code_shift(srch_code_shift),
      .srch_code_bit(srch_code_bit),
      .srch_chip_valid(srch_chip_valid),
      .srch_chip_i(srch_chip_i),
      .srch_chip_q(srch_chip_q),
      .srch_run_start(srch_run_start),
      .srch_amag(srch_amag),
      .srch_run_busy(srch_run_busy),
      .srch_row_read(srch_row_read),
      .srch_q_valid(srch_q_valid),
      .srch_q_seg(srch_q_seg),
      .srch_q_count(srch_q_count),
      .srch_q_sum(srch_q_sum)
  );

  // ---------------------------------------------------------------------
  // environment: reset, then one run from the first cycle after it, with
  // neither chips, code loads nor a clear while it runs. Every later run
  // starts from the same control state on an empty pipeline, and the window,
  // the code and the unreset datapath registers start free, so this one run
  // stands for all of them.

  logic started = 1'b0;
  logic after_reset = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    after_reset <= started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
    assume (srch_run_start == (started && !after_reset));
    if (started) begin
      assume (!srch_chip_valid);
      assume (!srch_code_shift);
      assume (!srch_clear);
    end
  end

  // ---------------------------------------------------------------------
  // the newest M samples and the code, taken as the run starts

  logic [M*8-1:0] samples;
  logic [255:0] code;
  logic taken;

  always @(posedge clk) begin
    if (u_corr.srch_start_wait[1]) begin
      samples <= u_corr.srch_window[M*8-1:0];
      code <= u_corr.srch_code;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= 1'b0;
    else if (u_corr.srch_start_wait[1]) taken <= 1'b1;
  end

  // T_j = sum over i of y(t-M+1+i) * c((j-1)M+i), with y(t-p) in window entry p
  function automatic logic signed [12:0] segment_sum(input logic [6:0] segment, input logic part_q);
    logic signed [12:0] sum;
    logic [7:0] entry;
    logic signed [12:0] level;
    logic [7:0] chip;
    sum = 13'sd0;
    for (int i = 0; i < M; i++) begin
      entry = samples[(M-1-i)*8+:8];
      level = part_q ? 13'(signed'({entry[3:0], 1'b1})) : 13'(signed'({entry[7:4], 1'b1}));
      chip = 8'((segment - 7'd1) * M + i);
      sum = code[chip] ? sum - level : sum + level;
    end
    return sum;
  endfunction

  function automatic logic [Q_W-1:0] quarter_square(input logic [12:0] sum_i, input logic [12:0] sum_q);
    logic signed [11:0] half_i;
    logic signed [11:0] half_q;
    half_i = sum_i[12:1];
    half_q = sum_q[12:1];
    return Q_W'(half_i * half_i) + Q_W'(half_q * half_q);
  endfunction

  // ---------------------------------------------------------------------
  // every segment sum handed to the squarers is the direct T_j, the
  // segments of the run come 1 to N in order, and each |T|^2/4 is formed
  // from the sums of the cycle before

  logic [7:0] next_segment;
  logic [3*13-1:0] t_i_q;
  logic [3*13-1:0] t_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_segment <= 8'd1;
    else if (u_corr.srch_valid_s3) next_segment <= next_segment + {6'd0, u_corr.srch_count_s3};
  end

  always @(posedge clk) begin
    t_i_q <= u_corr.srch_t_i_s3;
    t_q_q <= u_corr.srch_t_q_s3;
  end

  // the row read comes with the sums of the first tap cycle
  logic first_s2;
  logic first_s3;

  always @(posedge clk) begin
    first_s2 <= u_corr.srch_run && u_corr.srch_k == 5'd0;
    first_s3 <= first_s2;
  end

  wire [6:0] seg_s3 = u_corr.srch_seg_s3;
  wire [1:0] count_s3 = u_corr.srch_count_s3;

  always @(*) begin
    if (after_reset) assert (srch_row_read == first_s3);
    if (taken && !u_corr.srch_run && !u_corr.srch_valid_s2 && !u_corr.srch_valid_s3 && !srch_q_valid)
      assert (next_segment == 8'(SEGMENTS + 1));
    if (started && u_corr.srch_valid_s3) begin
      assert (taken);
      assert ({1'b0, seg_s3} == next_segment);
      assert (count_s3 != 2'd0);
      assert ({1'b0, seg_s3} + {6'd0, count_s3} <= 8'(SEGMENTS + 1));
    end
    for (int segment = 1; segment <= SEGMENTS; segment++) begin
      for (int slot = 0; slot < 3; slot++) begin
        if (started && u_corr.srch_valid_s3 && slot < count_s3 && seg_s3 + 7'(slot) == 7'(segment)) begin
          assert (u_corr.srch_t_i_s3[slot*13+:13] == segment_sum(7'(segment), 1'b0));
          assert (u_corr.srch_t_q_s3[slot*13+:13] == segment_sum(7'(segment), 1'b1));
        end
      end
    end
    if (started && srch_q_valid) begin
      for (int slot = 0; slot < 3; slot++) begin
        if (slot < srch_q_count) assert (srch_q_sum[slot*Q_W+:Q_W] == quarter_square(t_i_q[slot*13+:13], t_q_q[slot*13+:13]));
      end
    end
  end

endmodule
