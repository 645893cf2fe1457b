// Decoder checks
module gb_vit_input_chk (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_pop,
    input logic vit_fifo_full,
    input logic vit_slip,
    input logic vit_pair_take,
    input logic vit_pair_valid
);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && vit_fifo_full && !fifo_pop))
  else $error("decoder symbol FIFO overflow");

  a_take_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n) vit_pair_take |-> vit_pair_valid)
  else $error("pair taken while none is formed");

  a_slip_not_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(vit_slip && vit_pair_take))
  else $error("slip in the same cycle as a pair grant");

endmodule

module gb_viterbi_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_abort,
    input logic fsy_bit_ready,
    input logic vit_bit_valid,
    input logic [0:0] vit_bit_chan,
    input logic vit_bit,
    input logic [NCH-1:0] vit_abort_ack,
    input logic acs_commit,
    input logic [0:0] acs_chan,
    input logic [7:0] acs_row,
    input logic [NCH-1:0] block_seen,
    input logic [NCH-1:0] tb_pending,
    input logic vit_illegal,
    input logic [NCH-1:0] vit_fault,
    input logic [NCH-1:0] vit_restart
);

  a_bit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_bit_valid && !fsy_bit_ready |=> vit_bit_valid && $stable(
      vit_bit_chan
  ) && $stable(
      vit_bit
  ))
  else $error("decoded bit changed before it was taken");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(vit_bit_valid))
  else $error("vit_bit_valid unknown");

  a_bit_chan_exists :
  assert property (@(posedge clk) disable iff (!rst_n) vit_bit_valid |-> int'(vit_bit_chan) < NCH)
  else $error("decoded bit for a channel that does not exist");

  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_chan
      a_ack_after_abort :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(vit_abort_ack[c]) |-> seq_abort[c])
      else $error("abort acknowledged without a request");

      a_ack_released :
      assert property (@(posedge clk) disable iff (!rst_n) !seq_abort[c] |=> !vit_abort_ack[c])
      else $error("abort acknowledge held after the request fell");

      a_traceback_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(acs_commit && acs_chan == c && acs_row[5:0] == 6'h3F && block_seen[c] && tb_pending[c]))
      else $error("traceback still pending when the next block completed");
    end
  endgenerate


  // upset checks: a fault only with the illegal pulse
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (vit_fault != '0) |-> vit_illegal)
  else $error("vit fault without an illegal state");

  a_fault_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) (vit_fault & ~vit_restart) == '0)
  else $error("decoder fault without a restart of the channel");

endmodule

bind gb_vit_input gb_vit_input_chk u_vit_input_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_pop(fifo_pop),
    .vit_fifo_full(vit_fifo_full),
    .vit_slip(vit_slip),
    .vit_pair_take(vit_pair_take),
    .vit_pair_valid(vit_pair_valid)
);

bind gb_viterbi gb_viterbi_chk #(
    .NCH(NCH)
) u_viterbi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_abort(seq_abort),
    .fsy_bit_ready(fsy_bit_ready),
    .vit_bit_valid(vit_bit_valid),
    .vit_bit_chan(vit_bit_chan),
    .vit_bit(vit_bit),
    .vit_abort_ack(vit_abort_ack),
    .acs_commit(acs_commit),
    .acs_chan(acs_chan),
    .acs_row(acs_row),
    .block_seen(block_seen),
    .tb_pending(tb_pending),
    .vit_illegal(vit_illegal),
    .vit_fault(vit_fault),
    .vit_restart(vit_restart)
);
