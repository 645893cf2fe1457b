// Assertions on the weak search's FFT job handshake and double buffer
module gb_weak_job_chk (
    input logic clk,
    input logic rst_n,
    input logic job_stop,
    input logic [8:0] job_bits,
    input logic [8:0] job_stored,
    input logic job_collect,
    input logic pmf_bit_start,
    input logic pmf_bit_done,
    input logic fft_weak_grant,
    input logic weak_req,
    input logic job_hold,
    input logic job_store_set,
    input logic job_store_half,
    input logic job_storing,
    input logic job_finishing,
    input logic job_ready,
    input logic job_ready_half,
    input logic job_acc_on,
    input logic job_acc_half,
    input logic job_bit_go,
    input logic job_release
);

  wire [2:0] bits_in_memory = 3'(job_storing) + 3'(job_finishing) + 3'(job_ready) + 3'(job_acc_on);

  // The job keeps no half for a bit whose last sums are still being written,
  // so the checker keeps its own.
  logic finishing_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) finishing_half <= 1'b0;
    else if (pmf_bit_start && job_storing) finishing_half <= job_store_half;
  end

  // The request is a one-cycle pulse that the arbiter grants or refuses in
  // the same cycle, so a refused bit is dropped and never asked for again.
  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) weak_req |=> !weak_req);
  a_req_after_bit_start :
  assert property (@(posedge clk) disable iff (!rst_n) weak_req |-> $past(pmf_bit_start));
  a_req_withdrawn_at_stop :
  assert property (@(posedge clk) disable iff (!rst_n) job_stop |-> !weak_req);
  a_req_bit_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) weak_req |-> job_collect);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) fft_weak_grant |-> weak_req);
  a_store_within_dwell :
  assert property (@(posedge clk) disable iff (!rst_n) job_store_set |-> job_stored < job_bits);

  // ownership of the FFT memory
  a_hold_from_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_hold) |-> $past(job_store_set));
  a_release_owning :
  assert property (@(posedge clk) disable iff (!rst_n) job_release |-> job_hold);
  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_release |=> !job_hold && !job_release);
  a_release_empty :
  assert property (@(posedge clk) disable iff (!rst_n) job_release |-> bits_in_memory == 3'd0);
  a_bits_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (bits_in_memory != 3'd0) |-> job_hold);

  // double buffer
  a_two_bits :
  assert property (@(posedge clk) disable iff (!rst_n) bits_in_memory <= 3'd2);
  a_store_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_store_set |-> !(job_finishing && (finishing_half == job_store_half)) &&
                        !(job_ready && (job_ready_half == job_store_half)) &&
                        !(job_acc_on && (job_acc_half == job_store_half)));
  a_done_stored :
  assert property (@(posedge clk) disable iff (!rst_n) pmf_bit_done |-> job_finishing);
  a_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pmf_bit_done |-> !job_ready || job_bit_go);
  a_one_bit_accumulated :
  assert property (@(posedge clk) disable iff (!rst_n) job_bit_go |-> !job_acc_on);

endmodule

bind gb_weak_job gb_weak_job_chk u_weak_job_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_stop(job_stop),
    .job_bits(job_bits),
    .job_stored(job_stored),
    .job_collect(job_collect),
    .pmf_bit_start(pmf_bit_start),
    .pmf_bit_done(pmf_bit_done),
    .fft_weak_grant(fft_weak_grant),
    .weak_req(weak_req),
    .job_hold(job_hold),
    .job_store_set(job_store_set),
    .job_store_half(job_store_half),
    .job_storing(job_storing),
    .job_finishing(job_finishing),
    .job_ready(job_ready),
    .job_ready_half(job_ready_half),
    .job_acc_on(job_acc_on),
    .job_acc_half(job_acc_half),
    .job_bit_go(job_bit_go),
    .job_release(job_release)
);
