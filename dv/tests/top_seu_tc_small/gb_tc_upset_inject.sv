// Upsets of the telecommand decoder's context state, made from inside the decoder's scope
package gb_tc_upset_pkg;
  // channel whose context state takes an upset at the next falling edge, -1 for none
  int state_request = -1;
  int state_bit = 0;
  int done = 0;
endpackage

module gb_tc_upset_inject (
    input logic clk
);
  import gb_tc_upset_pkg::*;

  // The bit is deposited, not forced, so that the decoder's own recovery at
  // the end of the cycle takes it back as it would after a real upset.
  always @(negedge clk) begin
    if (state_request == 0) begin
      g_ctx[0].u_ctx.state[state_bit] = ~g_ctx[0].u_ctx.state[state_bit];
      state_request = -1;
      done++;
    end
  end
endmodule

bind gb_tc_dec gb_tc_upset_inject u_tc_upset_inject (.clk(clk));
