// Assertions on the weak search's handshakes, FFT job and abort
module gb_weak_search_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_weak_req,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] weak_grant,
    input logic [NCH-1:0] weak_done,
    input logic [NCH-1:0] weak_dop_set_valid,
    input logic [NCH-1:0] weak_code_req,
    input logic [NCH-1:0] weak_abort_ack,
    input logic weak_req,
    input logic weak_release,
    input logic weak_wr_valid,
    input logic weak_start,
    input logic weak_rd_valid,
    input logic fft_weak_grant,
    input logic weak_illegal,
    input logic ws_hold,
    input logic ws_busy,
    input logic ram_we,
    input logic ram_cs,
    input logic acc_bit_end,
    input logic job_acc_on
);

  wire [NCH-1:0] served_abort = weak_grant & seq_abort;

  // one channel at a time
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(weak_grant));
  a_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (weak_done & ~weak_grant) == '0);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (weak_done != '0) |=> (weak_done == '0));
  a_dop_set_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (weak_dop_set_valid & ~(weak_grant & seq_weak_req & ~seq_abort)) == '0);
  a_code_req_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (weak_code_req & ~weak_grant) == '0);

  // FFT job: requests are single pulses, and the port is used only while held
  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) weak_req |=> !weak_req);
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) weak_wr_valid |-> ws_hold);
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) weak_start |-> ws_hold);
  a_grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (weak_req && fft_weak_grant) |=> ws_hold || !ws_busy);
  a_idle_free :
  assert property (@(posedge clk) disable iff (!rst_n) !ws_busy |-> !ws_hold);

  // abort: nothing written in or after the abort cycle of the served channel
  a_abort_no_fft_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (served_abort != '0) |-> !weak_wr_valid && !weak_start && !weak_req);
  a_abort_no_ram_write :
  assert property (@(posedge clk) disable iff (!rst_n) (served_abort != '0) |-> !(ram_cs && ram_we));
  a_abort_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) (served_abort != '0) |-> weak_done == '0);
  a_abort_releases :
  assert property (@(posedge clk) disable iff (!rst_n) (served_abort != '0) |-> weak_release);
  for (genvar c = 0; c < NCH; c++) begin : g_ack
    a_ack_follows :
    assert property (@(posedge clk) disable iff (!rst_n) weak_abort_ack[c] == $past(seq_abort[c]));
  end

  // a bit's accumulation ends only while the job has one running
  a_bit_end_running :
  assert property (@(posedge clk) disable iff (!rst_n) acc_bit_end |-> job_acc_on);

  // upset check
  a_illegal_idle :
  assert property (@(posedge clk) disable iff (!rst_n) weak_illegal |=> !ws_busy && !ws_hold);

endmodule

bind gb_weak_search gb_weak_search_chk #(
    .NCH(NCH)
) u_weak_search_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_weak_req(seq_weak_req),
    .seq_abort(seq_abort),
    .weak_grant(weak_grant),
    .weak_done(weak_done),
    .weak_dop_set_valid(weak_dop_set_valid),
    .weak_code_req(weak_code_req),
    .weak_abort_ack(weak_abort_ack),
    .weak_req(weak_req),
    .weak_release(weak_release),
    .weak_wr_valid(weak_wr_valid),
    .weak_start(weak_start),
    .weak_rd_valid(weak_rd_valid),
    .fft_weak_grant(fft_weak_grant),
    .weak_illegal(weak_illegal),
    .ws_hold(ws_hold),
    .ws_busy(ws_busy),
    .ram_we(u_acc.ram_we),
    .ram_cs(u_acc.ram_cs),
    .acc_bit_end(acc_bit_end),
    .job_acc_on(u_job.job_acc_on)
);
