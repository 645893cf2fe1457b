// FFT engine assertions
module gb_fft_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_fll_req,
    input logic weak_req,
    input logic [NCH-1:0] seq_abort,
    input logic fft_fll_grant,
    input logic [0:0] fft_grant_chan,
    input logic fft_weak_grant,
    input logic fft_busy,
    input logic fft_wr_ready,
    input logic fft_rd_ready,
    input logic fft_done,
    input logic fft_rd_data_valid,
    input logic [NCH-1:0] fft_abort_ack,
    input logic arb_own_fll,
    input logic arb_own_weak,
    input logic eng_run,
    input logic cl_start,
    input logic cl_rd_go,
    input logic [5:0] pipe_valid,
    input logic [13:0] pipe_p0_0,
    input logic [13:0] pipe_p1_0,
    input logic weak_wr_valid,
    input logic [13:0] weak_wr_addr,
    input logic [13:0] eng_base,
    input logic fft_illegal,
    input logic [NCH-1:0] fft_fault
);

  // A test that writes into the running half on purpose sets the flag and
  // reads the count, so the failure is counted without ending the run.
  int wr_half_fails = 0;
  bit wr_half_expected = 1'b0;

  function automatic logic [1:0] bank_of(input logic [13:0] point);
    return {point[13], ^point[13:1]};
  endfunction

  // ownership
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(arb_own_fll && arb_own_weak));
  a_grant_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_fll_grant && fft_weak_grant));
  a_fll_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) fft_fll_grant |-> !$past(fft_busy));
  a_fll_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_fll_grant |-> (($past(seq_fll_req & ~seq_abort) >> fft_grant_chan) & 1'b1) != '0);
  a_fll_grant_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fft_fll_grant |=> !fft_fll_grant);
  a_weak_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) fft_weak_grant |-> weak_req);
  a_busy_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_busy == (arb_own_fll || arb_own_weak || fft_weak_grant));
  a_abort_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_own_fll && seq_abort[fft_grant_chan]) |=> !arb_own_fll);

  // abort handshake
  for (genvar c = 0; c < NCH; c++) begin : g_ack
    a_ack_follows :
    assert property (@(posedge clk) disable iff (!rst_n) fft_abort_ack[c] == $past(seq_abort[c]));
  end

  // client handshakes
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_run |-> !fft_rd_ready && (!fft_wr_ready || arb_own_weak));

  // a write while a weak transform runs goes to the other half
  a_write_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_own_weak && eng_run && weak_wr_valid && fft_wr_ready) |->
      (weak_wr_addr[13] != eng_base[13]))
  else begin
    wr_half_fails++;
    if (!wr_half_expected) $error("weak write into the half being transformed");
  end
  a_ready_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_wr_ready |-> (arb_own_fll || arb_own_weak));
  a_start_open :
  assert property (@(posedge clk) disable iff (!rst_n) cl_start |-> fft_wr_ready);
  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fft_done |-> (arb_own_fll || arb_own_weak));
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cl_rd_go |-> ##2 fft_rd_data_valid);
  a_read_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) fft_rd_data_valid |-> $past(cl_rd_go, 2));

  // bank schedule
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_valid[0] && pipe_valid[5]));
  a_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_valid[0] |-> bank_of(pipe_p0_0) != bank_of(pipe_p1_0));
  a_run_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (pipe_valid != 6'd0) |-> eng_run);

  // upset check
  a_illegal_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_illegal |=> !arb_own_fll && !arb_own_weak && !eng_run && !fft_illegal);
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (fft_fault != '0) |-> fft_illegal);

endmodule

bind gb_fft gb_fft_chk #(
    .NCH(NCH)
) u_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fll_req(seq_fll_req),
    .weak_req(weak_req),
    .seq_abort(seq_abort),
    .fft_fll_grant(fft_fll_grant),
    .fft_grant_chan(fft_grant_chan),
    .fft_weak_grant(fft_weak_grant),
    .fft_busy(fft_busy),
    .fft_wr_ready(fft_wr_ready),
    .fft_rd_ready(fft_rd_ready),
    .fft_done(fft_done),
    .fft_rd_data_valid(fft_rd_data_valid),
    .fft_abort_ack(fft_abort_ack),
    .arb_own_fll(arb_own_fll),
    .arb_own_weak(arb_own_weak),
    .eng_run(eng_run),
    .cl_start(cl_start),
    .cl_rd_go(cl_rd_go),
    .pipe_valid(pipe_valid),
    .pipe_p0_0(pipe_p0[0]),
    .pipe_p1_0(pipe_p1[0]),
    .weak_wr_valid(weak_wr_valid),
    .weak_wr_addr(weak_wr_addr),
    .eng_base(eng_base),
    .fft_illegal(fft_illegal),
    .fft_fault(fft_fault)
);
