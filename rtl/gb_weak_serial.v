// Serial shift-and-add multiplier of the weak search. It multiplies an
// unsigned multiplicand by a 9-bit two's complement multiplier in nine cycles,
// one multiplier bit a cycle from the least significant, and takes new
// operands on go. The sign bit's step subtracts through the carry input
// instead of negating the multiplicand.
module gb_weak_serial #(
    parameter W = 48
) (
    input wire clk,
    input wire rst_n,
    input wire ser_go,
    input wire [W-1:0] ser_go_mcand,
    input wire [8:0] ser_go_mplier,
    output reg [W-1:0] ser_acc,
    output reg ser_run
);

  localparam [3:0] LAST_STEP = 4'd8;

  reg [W-1:0] ser_mcand;
  reg [8:0] ser_mplier;
  reg [3:0] ser_step;

  wire ser_last = (ser_step == LAST_STEP);
  wire ser_sub = ser_last && ser_mplier[0];
  wire [W-1:0] ser_term = ser_mplier[0] ? (ser_sub ? ~ser_mcand : ser_mcand) : {W{1'b0}};
  wire [W-1:0] ser_next = ser_acc + ser_term + {{(W - 1) {1'b0}}, ser_sub};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_mcand <= {W{1'b0}};
      ser_mplier <= 9'd0;
      ser_acc <= {W{1'b0}};
      ser_step <= 4'd0;
      ser_run <= 1'b0;
    end else if (ser_go) begin
      ser_mcand <= ser_go_mcand;
      ser_mplier <= ser_go_mplier;
      ser_acc <= {W{1'b0}};
      ser_step <= 4'd0;
      ser_run <= 1'b1;
    end else if (ser_run) begin
      ser_acc <= ser_next;
      ser_mcand <= ser_mcand << 1;
      ser_mplier <= ser_mplier >> 1;
      ser_step <= ser_step + 1'b1;
      if (ser_last) ser_run <= 1'b0;
    end
  end

endmodule
