// Multiplier of the loop engine with its operand schedule. The engine step
// picks the two operands, which are registered together with the product,
// so a product is ready two steps after its operands are chosen.
module gb_loop_mul (
    input wire clk,
    input wire rst_n,
    input wire [4:0] step,
    input wire signed [15:0] ei,
    input wire signed [15:0] eq,
    input wire signed [15:0] pi,
    input wire signed [15:0] pq,
    input wire signed [15:0] li,
    input wire signed [15:0] lq,
    input wire signed [15:0] pi0,
    input wire signed [15:0] pq0,
    input wire signed [15:0] e_code,
    input wire signed [15:0] e_pll,
    input wire signed [15:0] e_fll,
    input wire [7:0] mant_dll,
    input wire [7:0] mant_pp,
    input wire [7:0] mant_pi,
    input wire [7:0] mant_fll,
    input wire [31:0] word,
    input wire [15:0] aid_ratio,
    output reg signed [35:0] prod_q
);

  localparam OP_W = 16;
  localparam MANT_W = 8;
  localparam RATIO_W = 16;
  localparam MUL_W = 18;
  localparam PROD_W = 2 * MUL_W;

  localparam [4:0] STEP_AID = 5'd21;
  localparam [4:0] STEP_AID_LO = 5'd22;

  function signed [MUL_W-1:0] widen;
    input signed [OP_W-1:0] value;
    begin
      widen = {{(MUL_W - OP_W) {value[OP_W-1]}}, value};
    end
  endfunction

  function signed [MUL_W-1:0] mant;
    input [MANT_W-1:0] value;
    begin
      mant = {{(MUL_W - MANT_W) {1'b0}}, value};
    end
  endfunction

  reg signed [MUL_W-1:0] op_a;
  reg signed [MUL_W-1:0] op_b;
  reg signed [MUL_W-1:0] mul_a_q;
  reg signed [MUL_W-1:0] mul_b_q;
  wire signed [MUL_W-1:0] ratio_op = {{(MUL_W - RATIO_W) {1'b0}}, aid_ratio};

  // operands per step
  always @(*) begin
    op_a = {MUL_W{1'b0}};
    op_b = {MUL_W{1'b0}};
    case (step)
      5'd0: begin
        op_a = widen(ei);
        op_b = widen(ei);
      end
      5'd1: begin
        op_a = widen(eq);
        op_b = widen(eq);
      end
      5'd2: begin
        op_a = widen(li);
        op_b = widen(li);
      end
      5'd3: begin
        op_a = widen(lq);
        op_b = widen(lq);
      end
      5'd4: begin
        op_a = widen(pi);
        op_b = widen(pi);
      end
      5'd5: begin
        op_a = widen(pq);
        op_b = widen(pq);
      end
      5'd6: begin
        op_a = widen(pi);
        op_b = widen(pq);
      end
      5'd7: begin
        op_a = widen(pi0);
        op_b = widen(pq);
      end
      5'd8: begin
        op_a = widen(pq0);
        op_b = widen(pi);
      end
      5'd9: begin
        op_a = widen(pi0);
        op_b = widen(pi);
      end
      5'd10: begin
        op_a = widen(pq0);
        op_b = widen(pq);
      end
      5'd14: begin
        op_a = widen(e_code);
        op_b = mant(mant_dll);
      end
      5'd15: begin
        op_a = widen(e_pll);
        op_b = mant(mant_pp);
      end
      5'd16: begin
        op_a = widen(e_pll);
        op_b = mant(mant_pi);
      end
      5'd17: begin
        op_a = widen(e_fll);
        op_b = mant(mant_fll);
      end
      STEP_AID: begin
        op_a = {{(MUL_W - OP_W) {word[31]}}, word[31:OP_W]};
        op_b = ratio_op;
      end
      STEP_AID_LO: begin
        op_a = {{(MUL_W - OP_W) {1'b0}}, word[OP_W-1:0]};
        op_b = ratio_op;
      end
      default: begin
        op_a = {MUL_W{1'b0}};
        op_b = {MUL_W{1'b0}};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_q <= {MUL_W{1'b0}};
      mul_b_q <= {MUL_W{1'b0}};
      prod_q  <= {PROD_W{1'b0}};
    end else begin
      mul_a_q <= op_a;
      mul_b_q <= op_b;
      prod_q  <= mul_a_q * mul_b_q;
    end
  end

endmodule
