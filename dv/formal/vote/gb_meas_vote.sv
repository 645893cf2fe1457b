// Upsets of the voted registers of gb_meas, one copy in any cycle
module gb_meas_vote (
    input logic upset_a,
    input logic upset_b,
    input logic upset_c,
    input logic clk,
    input logic rst_n,
    input logic [1:0] reg_meas_ctrl,
    input logic [31:0] reg_meas_period,
    input logic reg_meas_trig,
    input logic core_meas_trig,
    input logic [2*32-1:0] trk_code_epoch,
    input logic [2*10-1:0] trk_code_chip,
    input logic [2*32-1:0] trk_code_frac,
    input logic [2*64-1:0] ddc_dop_phase,
    input logic [2*32-1:0] ddc_doppler_fcw,
    input logic [2*3-1:0] seq_state,
    input logic [2-1:0] seq_srst,
    input logic [2-1:0] loop_code_lock,
    input logic [2-1:0] loop_carr_lock,
    input logic [2-1:0] fsy_lock,
    input logic [9:0] tx_code_chip,
    input logic [31:0] tx_code_frac,
    input logic [31:0] tx_code_epoch,
    input logic tx_slaved,
    input logic [31:0] car_phase,
    input logic [31:0] car_src_word,
    input logic [11:0] car_residue,
    input logic car_follow,
    input logic car_pending,
    input logic reg_coh_en,
    input logic reg_coh_ch,
    input logic dma_meas_ready
);

  // record width from the register map
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  logic meas_rec_valid;
  logic [MEAS_REC_W-1:0] meas_rec_data;
  logic [MEAS_REC_W-1:0] meas_snapshot;
  logic [15:0] meas_seq;
  logic [31:0] meas_drop_count;
  logic meas_evt_record;
  logic meas_evt_drop;
  logic meas_illegal;

  gb_meas #(
      .NCH(2)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(reg_meas_ctrl),
      .reg_meas_period(reg_meas_period),
      .reg_meas_trig(reg_meas_trig),
      .core_meas_trig(core_meas_trig),
      .trk_code_epoch(trk_code_epoch),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .ddc_dop_phase(ddc_dop_phase),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .seq_state(seq_state),
      .seq_srst(seq_srst),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .fsy_lock(fsy_lock),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(meas_rec_valid),
      .meas_rec_data(meas_rec_data),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(meas_snapshot),
      .meas_seq(meas_seq),
      .meas_drop_count(meas_drop_count),
      .meas_evt_record(meas_evt_record),
      .meas_evt_drop(meas_evt_drop),
      .meas_illegal(meas_illegal)
  );

  // reset first, then at most one copy upset in any cycle
  logic started = 1'b0;
  logic [2:0] upset_q;

  always @(posedge clk) begin
    started <= 1'b1;
    upset_q <= {upset_c, upset_b, upset_a};
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume ({2'd0, upset_a} + {2'd0, upset_b} + {2'd0, upset_c} <= 3'd1);
  end

  // single upsets never make the queue pointers illegal
  always @(*) begin
    if (started && rst_n) assert (!meas_illegal);
  end

  gb_vote_copies #(
      .W(48)
  ) u_time (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_meas_time.copy0),
      .copy_b(u_unit.u_meas_time.copy1),
      .copy_c(u_unit.u_meas_time.copy2)
  );

  gb_vote_copies #(
      .W(16)
  ) u_seq_count (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_meas_seq_count.copy0),
      .copy_b(u_unit.u_meas_seq_count.copy1),
      .copy_c(u_unit.u_meas_seq_count.copy2)
  );

  gb_vote_copies #(
      .W(32)
  ) u_drop_total (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_meas_drop_total.copy0),
      .copy_b(u_unit.u_meas_drop_total.copy1),
      .copy_c(u_unit.u_meas_drop_total.copy2)
  );

  gb_vote_copies #(
      .W(2)
  ) u_queue_head (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_meas_queue_head.copy0),
      .copy_b(u_unit.u_meas_queue_head.copy1),
      .copy_c(u_unit.u_meas_queue_head.copy2)
  );

  gb_vote_copies #(
      .W(2)
  ) u_queue_tail (
      .clk(clk),
      .started(started && rst_n),
      .upset_q(upset_q),
      .copy_a(u_unit.u_meas_queue_tail.copy0),
      .copy_b(u_unit.u_meas_queue_tail.copy1),
      .copy_c(u_unit.u_meas_queue_tail.copy2)
  );

endmodule
