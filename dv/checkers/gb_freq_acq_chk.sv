// Frequency acquisition assertions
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
    input logic [NCH-1:0] fqa_fault,
    input logic fqa_stop,
    input logic cap_in_valid,
    input logic [2:0] cap_step,
    input logic [1:0] it_stage,
    input logic [2:0] it_phase,
    input logic [5:0] it_probe,
    input logic [5:0] it_j,
    input logic [31:0] pk_max,
    input logic [31:0] pk_left,
    input logic [31:0] pk_right,
    input logic [8:0] fqa_weight,
    input logic signed [20:0] up_offset_q,
    input logic signed [30:0] up_product_q
);

  localparam logic [2:0] ST_INTERP = 3'd5;
  localparam logic [2:0] ST_UPDATE = 3'd6;
  localparam logic [1:0] IT_TEST = 2'd1;
  localparam logic [1:0] IT_OFFSET = 2'd2;
  localparam logic [2:0] PH_COMPARE = 3'd7;
  // side, six probes of eight cycles, offset and three cycles of the step
  localparam int INTERP_CYCLES = 53;

  // j by testing every m from 1 to 32
  function automatic logic [5:0] j_count(input logic [31:0] p0, input logic [31:0] pl,
                                         input logic [31:0] pr);
    logic [31:0] pn;
    logic [5:0] j;
    pn = (pr > pl) ? pr : pl;
    j  = '0;
    if (pr != pl) begin
      for (int m = 1; m <= 32; m++) begin
        if (64'((2 * m - 1) * (2 * m - 1)) * p0 <= 64'((129 - 2 * m) * (129 - 2 * m)) * pn) j++;
      end
    end
    return j;
  endfunction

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
  assert property (@(posedge clk) disable iff (!rst_n) fqa_illegal |-> !fqa_start && !fqa_rd_valid &&
      !fqa_wr_valid)
  else $error("FFT request in an illegal state");

  // shared capture multiplier: one sample at a time, written five cycles on
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cap_in_valid |-> cap_step == 3'd0)
  else $error("sample arrived while the capture multiplier was busy");
  a_capture_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_step != 3'd0) && (cap_step != 3'd4) && !fqa_stop |=> cap_step == $past(cap_step) + 3'd1);
  a_capture_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_in_valid && !fqa_stop ##1 !fqa_stop [* 4] |=> fqa_wr_valid || fqa_illegal);

  // The probe walks down one bit per pass, the binary search ends on the
  // full count of j, and the job leaves INTERP within its cycle budget.
  a_probe_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fqa_state == ST_INTERP) && (it_stage == IT_TEST) && (it_phase == PH_COMPARE) && !fqa_stop |=>
      (it_probe == '0) || (it_probe == $past(it_probe) >> 1));
  a_fraction_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fqa_state == ST_INTERP) && (it_stage == IT_OFFSET) && !fqa_illegal |->
      it_j == j_count(pk_max, pk_left, pk_right));
  a_weighted_step :
  assert property (@(posedge clk) disable iff (!rst_n) (fqa_state == ST_UPDATE) && !fqa_illegal |->
      longint'(up_product_q) == longint'(up_offset_q) * longint'(fqa_weight));
  a_interp_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fqa_state == ST_INTERP) && ($past(fqa_state) != ST_INTERP) |-> ##[1:INTERP_CYCLES]
      (fqa_state != ST_INTERP));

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
    .fqa_fault(fqa_fault),
    .fqa_stop(fqa_stop),
    .cap_in_valid(cap_in_valid),
    .cap_step(cap_step),
    .it_stage(it_stage),
    .it_phase(it_phase),
    .it_probe(it_probe),
    .it_j(it_j),
    .pk_max(pk_max),
    .pk_left(pk_left),
    .pk_right(pk_right),
    .fqa_weight(fqa_weight),
    .up_offset_q(up_offset_q),
    .up_product_q(up_product_q)
);
