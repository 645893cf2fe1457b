// Segment sums and |T|^2/4 of the search correlator against the direct sums
module gb_srch_corr_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] srch_nlog2,
    input logic [2047:0] srch_window,
    input logic [255:0] srch_code,
    input logic srch_clear,
    input logic srch_chip_valid,
    input logic srch_run,
    input logic srch_code_shift,
    input logic [1:0] srch_start_wait,
    input logic srch_valid_s3,
    input logic [6:0] srch_seg_s3,
    input logic [1:0] srch_count_s3,
    input logic [38:0] srch_t_i_s3,
    input logic [38:0] srch_t_q_s3,
    input logic srch_q_valid,
    input logic [1:0] srch_q_count,
    input logic [68:0] srch_q_sum
);

  // window and code as the run starts
  logic [2047:0] samples;
  logic [255:0] code;
  logic [7:0] next_segment;
  logic [2:0] run_nlog2;
  logic disturbed;

  always @(posedge clk) begin
    if (srch_start_wait[1]) begin
      samples <= srch_window;
      code <= srch_code;
      run_nlog2 <= srch_nlog2;
    end
  end

  // A run cut by a clear, a new N, a chip or a code load during its taps is
  // not checked. The runs during the code load at the start of a job are
  // cut this way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) disturbed <= 1'b1;
    else if (srch_start_wait[1]) disturbed <= srch_clear || srch_chip_valid || srch_code_shift;
    else if (srch_clear || ((srch_chip_valid || srch_code_shift) && srch_run) || srch_nlog2 != run_nlog2)
      disturbed <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_segment <= 8'd1;
    else if (srch_start_wait[1]) next_segment <= 8'd1;
    else if (srch_valid_s3) next_segment <= next_segment + {6'd0, srch_count_s3};
  end

  // T_j = sum over i of y(t-M+1+i) * c((j-1)M+i), with y(t-p) in window entry p
  function automatic logic signed [12:0] segment_sum(input int segment, input logic part_q);
    int length;
    logic signed [12:0] sum;
    logic [7:0] entry;
    logic signed [12:0] level;
    length = 256 >> (srch_nlog2 > 3'd6 ? 6 : srch_nlog2);
    sum = 13'sd0;
    for (int i = 0; i < length; i++) begin
      entry = samples[(length-1-i)*8+:8];
      level = part_q ? 13'(signed'({entry[3:0], 1'b1})) : 13'(signed'({entry[7:4], 1'b1}));
      sum = code[((segment-1)*length+i)%256] ? sum - level : sum + level;
    end
    return sum;
  endfunction

  function automatic logic [22:0] quarter_square(input logic [12:0] sum_i, input logic [12:0] sum_q);
    logic signed [11:0] half_i;
    logic signed [11:0] half_q;
    half_i = sum_i[12:1];
    half_q = sum_q[12:1];
    return 23'(half_i * half_i) + 23'(half_q * half_q);
  endfunction

  logic sums_match;
  logic squares_match;
  logic [38:0] t_i_q;
  logic [38:0] t_q_q;

  always @(posedge clk) begin
    t_i_q <= srch_t_i_s3;
    t_q_q <= srch_t_q_s3;
  end

  always_comb begin
    sums_match = 1'b1;
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < srch_count_s3) begin
        if (srch_t_i_s3[slot*13+:13] != segment_sum(srch_seg_s3 + slot, 1'b0)) sums_match = 1'b0;
        if (srch_t_q_s3[slot*13+:13] != segment_sum(srch_seg_s3 + slot, 1'b1)) sums_match = 1'b0;
      end
    end
    squares_match = 1'b1;
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < srch_q_count &&
          srch_q_sum[slot*23+:23] != quarter_square(t_i_q[slot*13+:13], t_q_q[slot*13+:13]))
        squares_match = 1'b0;
    end
  end


  a_segment_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      srch_valid_s3 && !disturbed |-> {1'b0, srch_seg_s3} == next_segment && srch_count_s3 != 2'd0)
  else $error("segment out of order");

  a_segment_sum :
  assert property (@(posedge clk) disable iff (!rst_n) srch_valid_s3 && !disturbed |-> sums_match)
  else $error("segment sum differs from the direct sum over the window");

  a_quarter_square :
  assert property (@(posedge clk) disable iff (!rst_n) srch_q_valid && !disturbed |-> squares_match)
  else $error("|T|^2/4 differs from the squares of the segment sums");

endmodule

bind gb_srch_corr gb_srch_corr_chk u_srch_corr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .srch_nlog2(srch_nlog2),
    .srch_window(srch_window),
    .srch_code(srch_code),
    .srch_clear(srch_clear),
    .srch_chip_valid(srch_chip_valid),
    .srch_run(srch_run),
    .srch_code_shift(srch_code_shift),
    .srch_start_wait(srch_start_wait),
    .srch_valid_s3(srch_valid_s3),
    .srch_seg_s3(srch_seg_s3),
    .srch_count_s3(srch_count_s3),
    .srch_t_i_s3(srch_t_i_s3),
    .srch_t_q_s3(srch_t_q_s3),
    .srch_q_valid(srch_q_valid),
    .srch_q_count(srch_q_count),
    .srch_q_sum(srch_q_sum)
);
