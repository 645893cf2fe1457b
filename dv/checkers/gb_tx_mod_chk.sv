// Return-link modulator checks
module gb_tx_mod_chk (
    input logic clk,
    input logic rst_n,
    input logic tx_srst,
    input logic reg_tx_wr_valid,
    input logic tx_wr_ready,
    input logic tx_wr_take,
    input logic tx_wr_slot,
    input logic [1:0] tx_slot_full,
    input logic tx_take,
    input logic [1:0] tx_state,
    input logic tx_kind_data,
    input logic tx_rd_pend,
    input logic tx_rd_issue,
    input logic tx_sending,
    input logic tx_illegal,
    input logic tx_evt_frame,
    input logic tx_evt_idle,
    input logic tx_evt_slot_free,
    input logic tx_chip_on,
    input logic [9:0] tx_code_chip,
    input logic tx_mode,
    input logic [31:0] tx_step,
    input logic [31:0] tx_rx_rate_s2,
    input logic [31:0] tx_hold_rate_a,
    input logic [31:0] tx_hold_rate_b,
    input logic [31:0] tx_hold_rate_c,
    input logic tx_hold_valid_a,
    input logic tx_hold_valid_b,
    input logic tx_hold_valid_c,
    input logic [31:0] tx_epoch_a,
    input logic [31:0] tx_epoch_b,
    input logic [31:0] tx_epoch_c
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_BODY = 2'd2;
  localparam logic signed [33:0] STEER_MAX = 34'sd65536;

  wire signed [33:0] step_offset = $signed({2'b00, tx_step}) - $signed({2'b00, tx_rx_rate_s2});
  wire hold_differ = (tx_hold_rate_a != tx_hold_rate_b) || (tx_hold_rate_b != tx_hold_rate_c) ||
      (tx_hold_valid_a != tx_hold_valid_b) || (tx_hold_valid_b != tx_hold_valid_c) ||
      (tx_epoch_a != tx_epoch_b) || (tx_epoch_b != tx_epoch_c);

  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tx_wr_valid |-> tx_wr_ready)
  else $error("FIFO write offered with tx_wr_ready low");

  a_write_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tx_wr_take |-> !tx_slot_full[tx_wr_slot])
  else $error("FIFO write into a full slot");

  a_read_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_take && tx_state == ST_BODY && tx_kind_data |-> !tx_rd_pend && !$past(
      tx_rd_issue
  ))
  else $error("frame bit taken before its FIFO word was read");

  a_chip_range :
  assert property (@(posedge clk) disable iff (!rst_n) tx_code_chip < 10'd1023)
  else $error("transmit chip index out of range");

  a_chip_step :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_srst && !$past(
      tx_srst
  ) && $past(
      rst_n
  ) |-> tx_code_chip == $past(
      tx_code_chip
  ) || tx_code_chip == (($past(
      tx_code_chip
  ) == 10'd1022) ? 10'd0 : $past(
      tx_code_chip
  ) + 10'd1))
  else $error("transmit chip index moved by more than one chip");

  a_steer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_mode |-> step_offset <= STEER_MAX && step_offset >= -STEER_MAX)
  else $error("slaved step %0d away from the receive rate", step_offset);

  a_slot_free_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tx_evt_slot_free |-> tx_evt_frame)
  else $error("slot freed without a data frame sent");

  a_one_frame_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_evt_frame && tx_evt_idle))
  else $error("data and idle frame events in one cycle");

  a_srst_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) tx_srst |-> !tx_wr_ready)
  else $error("FIFO ready in soft reset");

  a_srst_chip :
  assert property (@(posedge clk) disable iff (!rst_n) tx_srst |-> !tx_chip_on)
  else $error("chip level on in soft reset");

  a_quiet_chip :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_sending |-> !tx_chip_on)
  else $error("chip level on while no frame is sent");

  a_illegal_recovers :
  assert property (@(posedge clk) disable iff (!rst_n) tx_illegal |=> tx_state == ST_IDLE)
  else $error("illegal frame state not returned to idle");

  a_hold_vote :
  assert property (@(posedge clk) disable iff (!rst_n) hold_differ |=> !hold_differ)
  else $error("held rate or epoch copies still differ one cycle later");

endmodule

bind gb_tx_mod gb_tx_mod_chk u_tx_mod_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_srst(tx_srst),
    .reg_tx_wr_valid(reg_tx_wr_valid),
    .tx_wr_ready(tx_wr_ready),
    .tx_wr_take(tx_wr_take),
    .tx_wr_slot(tx_wr_slot),
    .tx_slot_full(tx_slot_full),
    .tx_take(tx_take),
    .tx_state(tx_state),
    .tx_kind_data(tx_kind_data),
    .tx_rd_pend(tx_rd_pend),
    .tx_rd_issue(tx_rd_issue),
    .tx_sending(tx_sending),
    .tx_illegal(tx_illegal),
    .tx_evt_frame(tx_evt_frame),
    .tx_evt_idle(tx_evt_idle),
    .tx_evt_slot_free(tx_evt_slot_free),
    .tx_chip_on(tx_chip_on),
    .tx_code_chip(tx_code_chip),
    .tx_mode(u_code.tx_mode),
    .tx_step(u_code.tx_step),
    .tx_rx_rate_s2(u_code.tx_rx_rate_s2),
    .tx_hold_rate_a(u_code.u_tx_hold_rate.copy0),
    .tx_hold_rate_b(u_code.u_tx_hold_rate.copy1),
    .tx_hold_rate_c(u_code.u_tx_hold_rate.copy2),
    .tx_hold_valid_a(u_code.u_tx_hold_valid.copy0),
    .tx_hold_valid_b(u_code.u_tx_hold_valid.copy1),
    .tx_hold_valid_c(u_code.u_tx_hold_valid.copy2),
    .tx_epoch_a(u_code.u_tx_epoch.copy0),
    .tx_epoch_b(u_code.u_tx_epoch.copy1),
    .tx_epoch_c(u_code.u_tx_epoch.copy2)
);
