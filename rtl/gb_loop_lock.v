// Code and carrier lock detectors of every channel. Each interval end moves
// a detector's counter up when the test disagrees with the lock bit and down
// when it agrees, and the bit flips once the count reaches four times the
// LOCK_IN or LOCK_OUT field plus one. A channel that is not active holds both
// detectors cleared. The carrier hold flag tells the engine that the carrier
// detector is locked or leans towards lock, so the FLL term is dropped.
module gb_loop_lock #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] clear,
    input wire [NCH-1:0] update,
    input wire code_good,
    input wire carr_good,
    input wire [3:0] lock_in,
    input wire [3:0] lock_out,
    output reg [NCH-1:0] code_lock_q,
    output reg [NCH-1:0] carr_lock_q,
    output wire [NCH-1:0] carr_hold
);

  localparam LIMIT_W = 4;
  localparam COUNT_W = LIMIT_W + 2;

  reg [COUNT_W-1:0] code_count_q[0:NCH-1];
  reg [COUNT_W-1:0] carr_count_q[0:NCH-1];

  // Last count before the flip, 4*(field + 1) - 1. The compare is >= because
  // a commit can lower a field below a count already reached.
  wire [COUNT_W-1:0] in_last = {lock_in, 2'b11};
  wire [COUNT_W-1:0] out_last = {lock_out, 2'b11};

  genvar gh;
  generate
    for (gh = 0; gh < NCH; gh = gh + 1) begin : g_hold
      assign carr_hold[gh] = carr_lock_q[gh] | (carr_count_q[gh] != {COUNT_W{1'b0}});
    end
  endgenerate

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_lock_q <= {NCH{1'b0}};
      carr_lock_q <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        code_count_q[c] <= {COUNT_W{1'b0}};
        carr_count_q[c] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (clear[c]) begin
          code_lock_q[c]  <= 1'b0;
          carr_lock_q[c]  <= 1'b0;
          code_count_q[c] <= {COUNT_W{1'b0}};
          carr_count_q[c] <= {COUNT_W{1'b0}};
        end else if (update[c]) begin
          // code detector
          if (code_lock_q[c] == code_good) begin
            if (code_count_q[c] != {COUNT_W{1'b0}}) code_count_q[c] <= code_count_q[c] - 1'b1;
          end else if (code_count_q[c] >= (code_lock_q[c] ? out_last : in_last)) begin
            code_lock_q[c]  <= code_good;
            code_count_q[c] <= {COUNT_W{1'b0}};
          end else begin
            code_count_q[c] <= code_count_q[c] + 1'b1;
          end

          // carrier detector
          if (carr_lock_q[c] == carr_good) begin
            if (carr_count_q[c] != {COUNT_W{1'b0}}) carr_count_q[c] <= carr_count_q[c] - 1'b1;
          end else if (carr_count_q[c] >= (carr_lock_q[c] ? out_last : in_last)) begin
            carr_lock_q[c]  <= carr_good;
            carr_count_q[c] <= {COUNT_W{1'b0}};
          end else begin
            carr_count_q[c] <= carr_count_q[c] + 1'b1;
          end
        end
      end
    end
  end

endmodule
