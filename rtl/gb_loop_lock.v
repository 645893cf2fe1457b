// Code and carrier lock detectors of every channel. Each interval end moves
// the detectors of its channel with the two test results, and a channel
// that is not active holds both detectors cleared.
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
    output reg [NCH-1:0] carr_lock_q
);

  localparam LOCK_W = 4;

  reg [LOCK_W-1:0] code_count_q[0:NCH-1];
  reg [LOCK_W-1:0] carr_count_q[0:NCH-1];

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_lock_q <= {NCH{1'b0}};
      carr_lock_q <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        code_count_q[c] <= {LOCK_W{1'b0}};
        carr_count_q[c] <= {LOCK_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (clear[c]) begin
          code_lock_q[c]  <= 1'b0;
          carr_lock_q[c]  <= 1'b0;
          code_count_q[c] <= {LOCK_W{1'b0}};
          carr_count_q[c] <= {LOCK_W{1'b0}};
        end else if (update[c]) begin
          // a run of intervals against the lock bit flips it
          if (code_lock_q[c] == code_good) begin
            code_count_q[c] <= {LOCK_W{1'b0}};
          end else if (code_count_q[c] == (code_lock_q[c] ? lock_out : lock_in)) begin
            code_lock_q[c]  <= code_good;
            code_count_q[c] <= {LOCK_W{1'b0}};
          end else begin
            code_count_q[c] <= code_count_q[c] + 1'b1;
          end

          if (carr_lock_q[c] == carr_good) begin
            carr_count_q[c] <= {LOCK_W{1'b0}};
          end else if (carr_count_q[c] == (carr_lock_q[c] ? lock_out : lock_in)) begin
            carr_lock_q[c]  <= carr_good;
            carr_count_q[c] <= {LOCK_W{1'b0}};
          end else begin
            carr_count_q[c] <= carr_count_q[c] + 1'b1;
          end
        end
      end
    end
  end

endmodule
