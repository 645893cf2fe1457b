// Search chain aggregate against its own inputs
module gb_srch_chain_chk (
    input logic clk,
    input logic rst_n,
    input logic srch_clear,
    input logic [2:0] srch_nlog2,
    input logic srch_pass_start,
    input logic srch_row_read,
    input logic srch_q_valid,
    input logic [6:0] srch_q_seg,
    input logic [1:0] srch_q_count,
    input logic [68:0] srch_q_sum,
    input logic srch_rn_valid,
    input logic [22:0] srch_rn
);

  localparam Z_W = 21;
  localparam Q_W = 23;

  // Z_j of every row as the recursion gives it, and how many of Z_1 up to
  // Z_(N-1) are known since the pass started
  logic [Z_W-1:0] expected[0:255][1:63];
  logic [6:0] known[0:255];
  logic [7:0] row_next;
  logic [7:0] row;
  logic [Z_W-1:0] old_row[1:63];
  logic [6:0] old_known;
  logic rn_due;
  logic rn_known;
  logic [Q_W-1:0] rn_expected;

  wire [7:0] segments = 8'd1 << srch_nlog2;
  wire [7:0] row_last = 8'd255 >> srch_nlog2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_next <= 8'd0;
      rn_due <= 1'b0;
      for (int r = 0; r < 256; r++) known[r] <= 7'd0;
    end else if (srch_clear || srch_pass_start) begin
      row_next <= 8'd0;
      rn_due <= 1'b0;
      for (int r = 0; r < 256; r++) known[r] <= 7'd0;
    end else begin
      rn_due <= 1'b0;
      if (srch_row_read) begin
        row <= row_next;
        row_next <= (row_next == row_last) ? 8'd0 : row_next + 8'd1;
        for (int j = 1; j < 64; j++) old_row[j] <= expected[row_next][j];
        old_known <= known[row_next];
        known[row_next] <= ({1'b0, known[row_next]} + 8'd1 >= segments) ? 7'(segments - 8'd1) : known[row_next] + 7'd1;
      end
      if (srch_q_valid) begin
        for (int slot = 0; slot < 3; slot++) begin
          if (slot < srch_q_count) begin
            if ({1'b0, srch_q_seg} + 8'(slot) < segments) begin
              expected[row][srch_q_seg+slot] <= (srch_q_seg + 7'(slot) == 7'd1 ? Z_W'(0) : old_row[srch_q_seg+slot-1]) +
                  srch_q_sum[slot*Q_W+:Z_W];
            end else if ({1'b0, srch_q_seg} + 8'(slot) == segments) begin
              rn_due <= 1'b1;
              rn_known <= (segments == 8'd1) || ({1'b0, old_known} == segments - 8'd1);
              rn_expected <= (segments == 8'd1 ? Q_W'(0) : {2'b00, old_row[segments == 8'd1 ? 1 : segments-1]}) + srch_q_sum[slot*Q_W+:Q_W];
            end
          end
        end
      end
    end
  end

  a_rn_once :
  assert property (@(posedge clk) disable iff (!rst_n) srch_rn_valid == rn_due)
  else $error("R_N not exactly one cycle after segment N");

  a_rn_recursion :
  assert property (@(posedge clk) disable iff (!rst_n) srch_rn_valid && rn_known |-> srch_rn == rn_expected)
  else $error("R_N differs from Z_(N-1)(t-M) + q_N of the recursion");

endmodule

bind gb_srch_chain gb_srch_chain_chk u_srch_chain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .srch_clear(srch_clear),
    .srch_nlog2(srch_nlog2),
    .srch_pass_start(srch_pass_start),
    .srch_row_read(srch_row_read),
    .srch_q_valid(srch_q_valid),
    .srch_q_seg(srch_q_seg),
    .srch_q_count(srch_q_count),
    .srch_q_sum(srch_q_sum),
    .srch_rn_valid(srch_rn_valid),
    .srch_rn(srch_rn)
);
