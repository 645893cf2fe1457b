// Upsets of the telecommand decoder's channel 0 registers, made from inside the decoder's scope
package gb_tc_upset_pkg;
  // channel whose context state takes an upset at the next falling edge, -1 for none
  int state_request = -1;
  int state_bit = 0;
  int done = 0;

  // kinds of datapath upset, each made at the first falling edge that finds
  // its moment
  localparam int HELD_BEFORE_B63 = 0;
  localparam int HELD_IN_JOB = 1;
  localparam int DERAND_COPY = 2;

  int datapath_request = -1;
  int derand_copy = 0;
  int derand_bit = 0;
  int datapath_done = 0;
  int flip_count;
  int flip_step;
  bit copies_apart;
  int copies_left_apart = 0;
endpackage

module gb_tc_upset_inject (
    input logic clk
);
  import gb_tc_upset_pkg::*;

  localparam logic [1:0] CTX_DECODE = 2'b10;
  localparam int JOB_IDLE = 0;
  localparam int JOB_SECOND_PASS = 2;

  // Before b63 the held bit 5 is b(count - 6) of the codeblock. In the
  // second pass at step k, bit 48 holds about b(k + 15), a bit that the pass
  // has still to read, so steps 10 to 30 keep it among b24 to b46.
  localparam int HELD_EARLY_BIT = 5;
  localparam int HELD_JOB_BIT = 48;

  // The bits are deposited, not forced, so that the decoder's own logic
  // takes them back at the next edge as it would after a real upset.
  always @(negedge clk) begin
    if (state_request == 0) begin
      g_ctx[0].u_ctx.state[state_bit] = ~g_ctx[0].u_ctx.state[state_bit];
      state_request = -1;
      done++;
    end

    // copies agree again one edge after a derandomizer upset
    if (copies_apart) begin
      copies_apart = 1'b0;
      if (g_ctx[0].u_ctx.u_derand.copy0 !== g_ctx[0].u_ctx.u_derand.copy1 ||
          g_ctx[0].u_ctx.u_derand.copy0 !== g_ctx[0].u_ctx.u_derand.copy2)
        copies_left_apart++;
    end

    case (datapath_request)
      HELD_BEFORE_B63: begin
        if (g_ctx[0].u_ctx.state == CTX_DECODE && u_job.state[JOB_IDLE] && g_ctx[0].u_ctx.count >= 8 &&
            g_ctx[0].u_ctx.count <= 56) begin
          flip_count = int'(g_ctx[0].u_ctx.count);
          g_ctx[0].u_ctx.held[HELD_EARLY_BIT] = ~g_ctx[0].u_ctx.held[HELD_EARLY_BIT];
          gb_tc_deliver_pkg::held_flip_count[0] = flip_count;
          gb_tc_deliver_pkg::held_flip[0] = HELD_EARLY_BIT;
          datapath_request = -1;
          datapath_done++;
        end
      end
      HELD_IN_JOB: begin
        if (u_job.state[JOB_SECOND_PASS] && u_job.chan_q == 1'b0 && u_job.step >= 10 && u_job.step <= 30) begin
          flip_step = int'(u_job.step);
          g_ctx[0].u_ctx.held[HELD_JOB_BIT] = ~g_ctx[0].u_ctx.held[HELD_JOB_BIT];
          gb_tc_deliver_pkg::check_reject_allowed[0] = 1'b1;
          datapath_request = -1;
          datapath_done++;
        end
      end
      DERAND_COPY: begin
        if (u_job.state[JOB_SECOND_PASS] && u_job.chan_q == 1'b0 && u_job.step >= 5 && u_job.step <= 40) begin
          flip_step = int'(u_job.step);
          case (derand_copy)
            0: g_ctx[0].u_ctx.u_derand.copy0[derand_bit] = ~g_ctx[0].u_ctx.u_derand.copy0[derand_bit];
            1: g_ctx[0].u_ctx.u_derand.copy1[derand_bit] = ~g_ctx[0].u_ctx.u_derand.copy1[derand_bit];
            default: g_ctx[0].u_ctx.u_derand.copy2[derand_bit] = ~g_ctx[0].u_ctx.u_derand.copy2[derand_bit];
          endcase
          copies_apart = 1'b1;
          datapath_request = -1;
          datapath_done++;
        end
      end
      default: ;
    endcase
  end
endmodule

bind gb_tc_dec gb_tc_upset_inject u_tc_upset_inject (.clk(clk));
