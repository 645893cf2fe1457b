// |T|^2/4 of the search correlator for every pair of even segment sums in
// range, handed on with its segment number and count one cycle later
module gb_srch_square_formal (
    input logic clk,
    input logic rst_n,
    input logic [2:0] srch_nlog2,
    input logic srch_clear,
    input logic srch_code_shift,
    input logic srch_code_bit,
    input logic srch_chip_valid,
    input logic [3:0] srch_chip_i,
    input logic [3:0] srch_chip_q,
    input logic srch_run_start
);

  localparam T_W = 13;
  localparam Q_W = 23;
  // largest |T|, 15 per product over M = 256
  localparam T_MAX = 3840;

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
      .srch_nlog2(srch_nlog2),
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

  // The segment sums start free. Every slot holds an even value of at most
  // T_MAX in magnitude, as the segment sum proofs show for the slots in use.
  logic started = 1'b0;
  logic [3*T_W-1:0] t_i_q;
  logic [3*T_W-1:0] t_q_q;
  logic valid_q;
  logic [6:0] seg_q;
  logic [1:0] count_q;

  always @(posedge clk) begin
    started <= 1'b1;
    t_i_q <= u_corr.srch_t_i_s3;
    t_q_q <= u_corr.srch_t_q_s3;
    valid_q <= u_corr.srch_valid_s3;
    seg_q <= u_corr.srch_seg_s3;
    count_q <= u_corr.srch_count_s3;
  end

  function automatic logic in_range(input logic signed [T_W-1:0] sum);
    return !sum[0] && sum >= -T_W'(T_MAX) && sum <= T_W'(T_MAX);
  endfunction

  // (T_I/2)^2 + (T_Q/2)^2, exactly, in 25 bits
  function automatic logic [24:0] quarter_square(input logic [T_W-1:0] sum_i, input logic [T_W-1:0] sum_q);
    logic signed [24:0] half_i;
    logic signed [24:0] half_q;
    half_i = 25'(signed'(sum_i[12:1]));
    half_q = 25'(signed'(sum_q[12:1]));
    return 25'(half_i * half_i + half_q * half_q);
  endfunction

  always @(*) begin
    assume (rst_n);
    assume (!srch_clear);
    if (!started) begin
      for (int slot = 0; slot < 3; slot++) begin
        assume (in_range(u_corr.srch_t_i_s3[slot*T_W+:T_W]));
        assume (in_range(u_corr.srch_t_q_s3[slot*T_W+:T_W]));
      end
    end else begin
      assert (srch_q_valid == valid_q);
      assert (srch_q_seg == seg_q);
      assert (srch_q_count == count_q);
      for (int slot = 0; slot < 3; slot++)
        assert ({2'b00, srch_q_sum[slot*Q_W+:Q_W]} == quarter_square(t_i_q[slot*T_W+:T_W], t_q_q[slot*T_W+:T_W]));
    end
  end

endmodule
