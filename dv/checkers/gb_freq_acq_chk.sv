// Assertions on frequency acquisition's FFT client port and its outputs
module gb_freq_acq_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_abort,
    input logic fft_wr_ready,
    input logic fft_rd_ready,
    input logic fqa_wr_valid,
    input logic fqa_start,
    input logic fqa_rd_valid,
    input logic fqa_release,
    input logic [NCH-1:0] fqa_dop_add_valid,
    input logic [NCH-1:0] fqa_upd_valid,
    input logic fqa_upd_in_bound,
    input logic [NCH-1:0] fqa_abort_ack,
    input logic [2:0] fqa_state,
    input logic up_accept,
    input logic fqa_illegal,
    input logic [NCH-1:0] fqa_fault
);

  // writes and start are never refused
  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fqa_wr_valid |-> fft_wr_ready);
  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fqa_start |-> fft_wr_ready);
  a_no_write_and_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(fqa_wr_valid && fqa_rd_valid));

  // update and report
  a_dop_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fqa_dop_add_valid));
  a_upd_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fqa_upd_valid));
  a_upd_after_dop :
  assert property (@(posedge clk) disable iff (!rst_n) (fqa_upd_valid != '0) && up_accept |-> $past(
      fqa_dop_add_valid
  ) == fqa_upd_valid);
  a_rejected_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fqa_upd_valid != '0) && !up_accept |-> $past(
      fqa_dop_add_valid
  ) == '0 && !fqa_upd_in_bound);
  a_dop_then_upd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fqa_dop_add_valid != '0) && (seq_abort == '0) |=> fqa_upd_valid == $past(
      fqa_dop_add_valid
  ) || (seq_abort != '0));
  a_release_with_upd :
  assert property (@(posedge clk) disable iff (!rst_n) fqa_release == (fqa_upd_valid != '0));
  a_quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fqa_dop_add_valid | fqa_upd_valid) & seq_abort) == '0);

  for (genvar c = 0; c < NCH; c++) begin : g_ack
    a_ack_follows :
    assert property (@(posedge clk) disable iff (!rst_n) fqa_abort_ack[c] == $past(seq_abort[c]));
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) fqa_rd_valid |-> fqa_state == 3'd4);


  // upset checks: a fault only with the illegal pulse
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (fqa_fault != '0) |-> fqa_illegal)
  else $error("fqa fault without an illegal state");

  a_illegal_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fqa_illegal |=> fqa_state == 3'd0)
  else $error("frequency acquisition not idle after an illegal state");

  a_no_start_when_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) fqa_illegal |-> !fqa_start && !fqa_rd_valid)
  else $error("FFT request in an illegal state");

endmodule

bind gb_freq_acq gb_freq_acq_chk #(
    .NCH(NCH)
) u_freq_acq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_abort(seq_abort),
    .fft_wr_ready(fft_wr_ready),
    .fft_rd_ready(fft_rd_ready),
    .fqa_wr_valid(fqa_wr_valid),
    .fqa_start(fqa_start),
    .fqa_rd_valid(fqa_rd_valid),
    .fqa_release(fqa_release),
    .fqa_dop_add_valid(fqa_dop_add_valid),
    .fqa_upd_valid(fqa_upd_valid),
    .fqa_upd_in_bound(fqa_upd_in_bound),
    .fqa_abort_ack(fqa_abort_ack),
    .fqa_state(fqa_state),
    .up_accept(up_accept),
    .fqa_illegal(fqa_illegal),
    .fqa_fault(fqa_fault)
);
