// Segment sums of the search correlator at N up to 32, checked tap cycle by
// tap cycle against the direct sum built 16 products at a time
module gb_srch_corr_cycle_formal #(
    parameter NLOG2 = 4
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
  localparam WIDE = (NLOG2 <= 4);
  // tap cycles per segment, 1 at N = 32 where a cycle holds two segments
  localparam SEG_CYCLES = WIDE ? (16 >> NLOG2) : 1;
  localparam T_W = 13;
  // window length of the wide modes, padded at N = 32 so that their slices
  // still elaborate
  localparam M_WIDE = WIDE ? M : 16;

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

  wire run = u_corr.srch_run;
  wire [4:0] run_k = u_corr.srch_k;
  wire valid_s2 = u_corr.srch_valid_s2;
  wire valid_s3 = u_corr.srch_valid_s3;
  wire in_flight = srch_run_busy || valid_s2 || u_corr.srch_emit_s2 || valid_s3 || srch_q_valid;

  // ---------------------------------------------------------------------
  // environment: reset first, then runs, each started on an empty pipeline.
  // No chip, code bit or clear arrives while a run is in flight, as in the
  // search unit. The window, the code and every datapath register without
  // a reset start free.

  logic started = 1'b0;
  logic settled = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
    if (srch_run_start) assume (!in_flight && !srch_clear);
    if (in_flight) begin
      assume (!srch_chip_valid);
      assume (!srch_code_shift);
      assume (!srch_clear);
    end
  end

  // ---------------------------------------------------------------------
  // the newest M samples and the code, taken as the run starts

  logic [M*8-1:0] samples;
  logic [255:0] code;
  wire [M_WIDE*8-1:0] samples_wide = (M_WIDE * 8)'(samples);

  always @(posedge clk) begin
    if (u_corr.srch_start_wait[1]) begin
      samples <= u_corr.srch_window[M*8-1:0];
      code <= u_corr.srch_code;
    end
  end

  // Code chips 16k to 16k+15 of the run, and the samples of tap cycle k
  // (window entries M-16-16s to M-1-16s at s = k mod C, C being the tap cycles
  // per segment). Both are picked by a case on k so that the solver sees
  // constant slices.
  function automatic logic [15:0] code_slice(input logic [4:0] k);
    logic [15:0] slice;
    slice = '0;
    for (int b = 0; b < 16; b++) if (k == 5'(b)) slice = code[16*b+:16];
    return slice;
  endfunction

  function automatic logic [255:0] code_rotated(input logic [4:0] k);
    logic [255:0] rotated;
    rotated = code;
    for (int b = 1; b < 16; b++) if (k == 5'(b)) rotated = (code >> (16 * b)) | (code << (256 - 16 * b));
    return rotated;
  endfunction

  function automatic logic [127:0] sample_block(input logic [4:0] k);
    logic [127:0] block;
    block = '0;
    if (WIDE) begin
      for (int b = 0; b < SEG_CYCLES; b++) if ((k % SEG_CYCLES) == 5'(b)) block = samples_wide[(M_WIDE-16-16*b)*8+:128];
    end else begin
      block = {samples[63:0], samples[63:0]};
    end
    return block;
  endfunction

  // Direct sum over products i = 16(k mod C) + lane of segment j = k/C + 1
  // (two segments of 8 at N = 32), lane = first to first+count-1. Sample i of
  // a segment is y(t-M+1+i), in window entry M-1-i, and its code chip is
  // (j-1)M + i = 16k + lane.
  function automatic logic signed [T_W-1:0] chunk_sum(input logic [4:0] k, input int first, input int count,
                                                     input logic part_q);
    logic signed [T_W-1:0] sum;
    logic [127:0] block;
    logic [15:0] chips;
    logic [7:0] entry;
    logic signed [T_W-1:0] level;
    logic signed [T_W-1:0] group_sum;
    logic signed [T_W-1:0] pair_sum;
    block = sample_block(k);
    chips = code_slice(k);
    // groups of four, then pairs of groups
    sum = '0;
    for (int group = first / 4; group < (first + count) / 4; group++) begin
      group_sum = '0;
      for (int lane = 4 * group; lane < 4 * group + 4; lane++) begin
        entry = block[(15-lane)*8+:8];
        level = part_q ? T_W'(signed'({entry[3:0], 1'b1})) : T_W'(signed'({entry[7:4], 1'b1}));
        group_sum = chips[lane] ? group_sum - level : group_sum + level;
      end
      if (group % 2 == 0) pair_sum = group_sum;
      else sum = sum + (pair_sum + group_sum);
    end
    return sum;
  endfunction

  function automatic logic bounded_by(input logic signed [T_W-1:0] value, input int bound);
    return (value >= -T_W'(bound)) && (value <= T_W'(bound));
  endfunction

  // ---------------------------------------------------------------------
  // the harness' own tap cycle count and segment sums

  logic [4:0] k_s2;
  logic [4:0] k_s3;
  logic run_q;
  logic [4:0] k_q;
  logic start_q;
  logic first_s2;
  logic first_s3;
  logic signed [T_W-1:0] sum_i;
  logic signed [T_W-1:0] sum_q;

  wire start_s2 = (k_s2 % SEG_CYCLES) == 0;
  wire emit_s2 = (k_s2 % SEG_CYCLES) == SEG_CYCLES - 1;
  wire signed [T_W-1:0] chunk_i_s2 = chunk_sum(k_s2, 0, 16, 1'b0);
  wire signed [T_W-1:0] chunk_q_s2 = chunk_sum(k_s2, 0, 16, 1'b1);

  always @(posedge clk) begin
    k_s2 <= run_k;
    k_s3 <= k_s2;
    run_q <= run;
    k_q <= run_k;
    start_q <= u_corr.srch_start_wait[1];
    first_s2 <= run && run_k == 5'd0;
    first_s3 <= first_s2;
    if (valid_s2) begin
      sum_i <= (start_s2 ? T_W'(0) : sum_i) + chunk_i_s2;
      sum_q <= (start_s2 ? T_W'(0) : sum_q) + chunk_q_s2;
    end
  end

  // ---------------------------------------------------------------------
  // properties

  always @(*) begin
    if (started) begin
      // a run takes its 16 tap cycles in a row and walks the code in place
      if (run) begin
        assert (run_k <= 5'd15);
        assert (u_corr.srch_code == code_rotated(run_k));
        assert (u_corr.srch_seg_cycle == 4'(run_k % SEG_CYCLES));
        assert (u_corr.srch_block == 16'(1 << (SEG_CYCLES - 1 - run_k % SEG_CYCLES)));
        assert (u_corr.srch_seg_next == 7'(WIDE ? run_k / SEG_CYCLES + 1 : 2 * run_k + 1));
      end
      if (run_q && k_q != 5'd15) assert (run && run_k == k_q + 5'd1);
      if (run_q && k_q == 5'd15) assert (!run);
      if (run && run_k != 5'd0) assert (run_q && k_q == run_k - 5'd1);
      if (run && run_k == 5'd0) assert (start_q);
      assert (valid_s2 == run_q);
      if (u_corr.srch_start_wait[1]) assert (!run);
      if (in_flight && !u_corr.srch_start_wait[0] && !u_corr.srch_start_wait[1])
        assert (u_corr.srch_window[M*8-1:0] == samples);

      // stage 2 holds the adder tree of tap cycle k_s2
      if (valid_s2) begin
        assert (k_s2 <= 5'd15);
        assert (u_corr.srch_seg_start_s2 == start_s2);
        assert (u_corr.srch_emit_s2 == emit_s2);
        assert (u_corr.srch_seg_s2 == 7'(WIDE ? k_s2 / SEG_CYCLES + 1 : 2 * k_s2 + 1));
        assert (u_corr.srch_count_s2 == (WIDE ? 2'd1 : 2'd2));
        if (WIDE) begin
          assert (u_corr.srch_g16_i_s2 == 9'(chunk_i_s2));
          assert (u_corr.srch_g16_q_s2 == 9'(chunk_q_s2));
          if (!start_s2) begin
            assert (u_corr.srch_acc_i == sum_i);
            assert (u_corr.srch_acc_q == sum_q);
            assert (bounded_by(sum_i, 240 * (k_s2 % SEG_CYCLES)) && bounded_by(sum_q, 240 * (k_s2 % SEG_CYCLES)));
          end
        end else begin
          assert (u_corr.srch_g8_i_s2 == {8'(chunk_sum(k_s2, 8, 8, 1'b0)), 8'(chunk_sum(k_s2, 0, 8, 1'b0))});
          assert (u_corr.srch_g8_q_s2 == {8'(chunk_sum(k_s2, 8, 8, 1'b1)), 8'(chunk_sum(k_s2, 0, 8, 1'b1))});
        end
      end
      if (!valid_s2) assert (!u_corr.srch_emit_s2);

      // the row read comes with the sums of the first tap cycle
      if (settled) assert (srch_row_read == first_s3);

      // every segment sum handed to the squarers is the direct T_j, and
      // segment N leaves with the last tap cycle
      if (valid_s3) begin
        assert (k_s3 <= 5'd15);
        if (WIDE) begin
          assert ((k_s3 % SEG_CYCLES) == SEG_CYCLES - 1);
          assert (u_corr.srch_seg_s3 == 7'(k_s3 / SEG_CYCLES + 1));
          assert (u_corr.srch_count_s3 == 2'd1);
          assert (bounded_by(sum_i, 15 * M) && bounded_by(sum_q, 15 * M));
          assert (u_corr.srch_t_i_s3[0+:T_W] == sum_i);
          assert (u_corr.srch_t_q_s3[0+:T_W] == sum_q);
        end else begin
          assert (u_corr.srch_seg_s3 == 7'(2 * k_s3 + 1));
          assert (u_corr.srch_count_s3 == 2'd2);
          assert (u_corr.srch_t_i_s3[0+:T_W] == chunk_sum(k_s3, 0, 8, 1'b0));
          assert (u_corr.srch_t_q_s3[0+:T_W] == chunk_sum(k_s3, 0, 8, 1'b1));
          assert (u_corr.srch_t_i_s3[T_W+:T_W] == chunk_sum(k_s3, 8, 8, 1'b0));
          assert (u_corr.srch_t_q_s3[T_W+:T_W] == chunk_sum(k_s3, 8, 8, 1'b1));
        end
      end
    end
  end

endmodule
