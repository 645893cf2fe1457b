// Measurement latch checks
module gb_meas_chk (
    input logic clk,
    input logic rst_n,
    input logic meas_take,
    input logic meas_push,
    input logic meas_pop,
    input logic [1:0] meas_queue_count,
    input logic meas_rec_valid,
    input logic [607:0] meas_rec_data,
    input logic dma_meas_ready,
    input logic meas_evt_record,
    input logic meas_evt_drop,
    input logic meas_illegal,
    input logic [15:0] meas_seq,
    input logic [31:0] meas_drop_count,
    input logic [47:0] meas_time,
    input logic [47:0] meas_time_a,
    input logic [47:0] meas_time_b,
    input logic [47:0] meas_time_c,
    input logic [15:0] meas_seq_count_a,
    input logic [15:0] meas_seq_count_b,
    input logic [15:0] meas_seq_count_c,
    input logic [31:0] meas_drop_total_a,
    input logic [31:0] meas_drop_total_b,
    input logic [31:0] meas_drop_total_c,
    input logic [1:0] meas_queue_head_a,
    input logic [1:0] meas_queue_head_b,
    input logic [1:0] meas_queue_head_c,
    input logic [1:0] meas_queue_tail_a,
    input logic [1:0] meas_queue_tail_b,
    input logic [1:0] meas_queue_tail_c
);

  // every voted register, copy by copy
  wire [51:0] voted_a = {meas_seq_count_a, meas_drop_total_a, meas_queue_head_a, meas_queue_tail_a};
  wire [51:0] voted_b = {meas_seq_count_b, meas_drop_total_b, meas_queue_head_b, meas_queue_tail_b};
  wire [51:0] voted_c = {meas_seq_count_c, meas_drop_total_c, meas_queue_head_c, meas_queue_tail_c};

  // records held, counted from pushes and pops
  logic [2:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 3'd0;
    else if (meas_illegal) held <= 3'd0;
    else held <= held + 3'(meas_push) - 3'(meas_pop);
  end

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 3'd2)
  else $error("measurement queue holds more than two records");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !meas_illegal |-> held == 3'(meas_queue_count))
  else $error("queue state does not match the records pushed and taken");

  a_illegal_recovers :
  assert property (@(posedge clk) disable iff (!rst_n) meas_queue_count > 2'd2 |-> meas_illegal && !meas_rec_valid)
  else $error("illegal queue state not flagged");

  a_illegal_empties :
  assert property (@(posedge clk) disable iff (!rst_n) meas_illegal |=> meas_queue_count == 2'd0)
  else $error("illegal queue state not cleared");

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) meas_push |-> meas_queue_count < 2'd2)
  else $error("record pushed into a full queue");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_rec_valid && !dma_meas_ready |=> meas_illegal || (meas_rec_valid && $stable(
      meas_rec_data
  )))
  else $error("record changed before the DMA took it");

  a_take_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n) meas_take |=> meas_evt_record != meas_evt_drop)
  else $error("trigger neither recorded nor dropped, or both");

  a_event_has_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !meas_take |=> !meas_evt_record && !meas_evt_drop)
  else $error("record or drop event without a trigger");

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) meas_evt_record |-> meas_seq == $past(
      meas_seq
  ) + 16'd1)
  else $error("sequence number did not step with a record");

  a_seq_still :
  assert property (@(posedge clk) disable iff (!rst_n) !meas_evt_record |-> $stable(meas_seq))
  else $error("sequence number moved without a record");

  a_drop_step :
  assert property (@(posedge clk) disable iff (!rst_n) meas_evt_drop |-> meas_drop_count == $past(
      meas_drop_count
  ) + 32'd1)
  else $error("drop count did not step with a drop");

  a_drop_still :
  assert property (@(posedge clk) disable iff (!rst_n) !meas_evt_drop |-> $stable(meas_drop_count))
  else $error("drop count moved without a drop");

  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) meas_time != 48'd0 |-> meas_time == $past(
      meas_time
  ) + 48'd1)
  else $error("sample counter skipped");

  a_copies_repaired :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_time_a != meas_time_b || meas_time_a != meas_time_c |=>
      meas_time_a == meas_time_b && meas_time_a == meas_time_c)
  else $error("sample counter copies still disagree");

  a_voted_repaired :
  assert property (@(posedge clk) disable iff (!rst_n)
      voted_a != voted_b || voted_a != voted_c |=> voted_a == voted_b && voted_a == voted_c)
  else $error("sequence, drop or queue pointer copies still disagree");

endmodule

bind gb_meas gb_meas_chk u_meas_chk (
    .clk(clk),
    .rst_n(rst_n),
    .meas_take(meas_take),
    .meas_push(meas_push),
    .meas_pop(meas_pop),
    .meas_queue_count(meas_queue_count),
    .meas_rec_valid(meas_rec_valid),
    .meas_rec_data(meas_rec_data),
    .dma_meas_ready(dma_meas_ready),
    .meas_evt_record(meas_evt_record),
    .meas_evt_drop(meas_evt_drop),
    .meas_illegal(meas_illegal),
    .meas_seq(meas_seq),
    .meas_drop_count(meas_drop_count),
    .meas_time(meas_time),
    .meas_time_a(u_meas_time.copy0),
    .meas_time_b(u_meas_time.copy1),
    .meas_time_c(u_meas_time.copy2),
    .meas_seq_count_a(u_meas_seq_count.copy0),
    .meas_seq_count_b(u_meas_seq_count.copy1),
    .meas_seq_count_c(u_meas_seq_count.copy2),
    .meas_drop_total_a(u_meas_drop_total.copy0),
    .meas_drop_total_b(u_meas_drop_total.copy1),
    .meas_drop_total_c(u_meas_drop_total.copy2),
    .meas_queue_head_a(u_meas_queue_head.copy0),
    .meas_queue_head_b(u_meas_queue_head.copy1),
    .meas_queue_head_c(u_meas_queue_head.copy2),
    .meas_queue_tail_a(u_meas_queue_tail.copy0),
    .meas_queue_tail_b(u_meas_queue_tail.copy1),
    .meas_queue_tail_c(u_meas_queue_tail.copy2)
);
