// Trigger accounting and record order of the measurement latch, as in its proof
module gb_meas_order_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] reg_meas_ctrl,
    input logic [31:0] reg_meas_period,
    input logic reg_meas_trig,
    input logic core_meas_trig,
    input logic meas_rec_valid,
    input logic [607:0] meas_rec_data,
    input logic dma_meas_ready,
    input logic [607:0] meas_snapshot,
    input logic [15:0] meas_seq,
    input logic [31:0] meas_drop_count,
    input logic meas_evt_record,
    input logic meas_evt_drop
);

  localparam SEQ_WORD = 15;
  localparam PERIODIC = 0;
  localparam EXTERNAL = 1;

  // trigger reference
  logic [31:0] period_count;
  logic ext_q;
  logic [1:0] trig_pipe;
  wire [32:0] period_step = {1'b0, period_count} + 33'd1;
  wire epoch = reg_meas_ctrl[PERIODIC] && period_step >= {1'b0, reg_meas_period};
  wire trigger = epoch || (reg_meas_ctrl[EXTERNAL] && core_meas_trig && !ext_q) || reg_meas_trig;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count <= '0;
      ext_q <= 1'b0;
      trig_pipe <= '0;
    end else begin
      period_count <= (!reg_meas_ctrl[PERIODIC] || epoch) ? '0 : period_step[31:0];
      ext_q <= core_meas_trig;
      trig_pipe <= {trig_pipe[0], trigger};
    end
  end

  // records taken by the DMA so far
  logic [15:0] pops;
  wire pop = meas_rec_valid && dma_meas_ready;
  wire [15:0] head_seq = meas_rec_data[SEQ_WORD*32+:16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pops <= '0;
    else if (pop) pops <= pops + 16'd1;
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_pipe[1] |-> meas_evt_record != meas_evt_drop)
  else $error("trigger without exactly one record or drop");

  a_no_outcome_without_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      !trig_pipe[1] |-> !meas_evt_record && !meas_evt_drop)
  else $error("record or drop without a trigger");

  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_evt_drop |-> meas_drop_count == $past(meas_drop_count) + 32'd1)
  else $error("drop not counted");

  a_drop_count_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !meas_evt_drop && !$past(!rst_n) |-> meas_drop_count == $past(meas_drop_count))
  else $error("drop count moved without a drop");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) meas_rec_valid |-> head_seq == pops + 16'd1)
  else $error("record leaves out of order");

  a_newest_in_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_evt_record |-> meas_snapshot[SEQ_WORD*32+:16] == meas_seq)
  else $error("snapshot is not the newest record");

endmodule

bind gb_meas gb_meas_order_chk u_meas_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_meas_ctrl(reg_meas_ctrl),
    .reg_meas_period(reg_meas_period),
    .reg_meas_trig(reg_meas_trig),
    .core_meas_trig(core_meas_trig),
    .meas_rec_valid(meas_rec_valid),
    .meas_rec_data(meas_rec_data),
    .dma_meas_ready(dma_meas_ready),
    .meas_snapshot(meas_snapshot),
    .meas_seq(meas_seq),
    .meas_drop_count(meas_drop_count),
    .meas_evt_record(meas_evt_record),
    .meas_evt_drop(meas_evt_drop)
);
