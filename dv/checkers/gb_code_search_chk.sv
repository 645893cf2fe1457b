// Code search checkers
module gb_code_search_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_srch_req,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] srch_grant,
    input logic [NCH-1:0] srch_code_req,
    input logic [NCH-1:0] srch_slew_valid,
    input logic [NCH-1:0] srch_done,
    input logic [NCH-1:0] srch_abort_ack,
    input logic srch_obs_valid,
    input logic srch_run_start,
    input logic srch_chip_strobe,
    input logic srch_clear,
    input logic srch_run_busy,
    input logic srch_rn_valid,
    input logic srch_valid_x1,
    input logic srch_valid_x2,
    input logic srch_valid_x3,
    input logic srch_row_read,
    input logic srch_pre_run,
    input logic [6:0] srch_pre_step,
    input logic srch_illegal,
    input logic [NCH-1:0] srch_fault,
    input logic [2:0] srch_state
);

  // grant is one-hot or idle
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(srch_grant));

  // a channel is never granted while it aborts
  a_no_grant_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) ((srch_grant & seq_abort & $past(
      seq_abort
  )) == '0));

  // done, slew and code request only for the granted channel
  a_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ((srch_done & ~srch_grant) == '0));
  a_slew_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ((srch_slew_valid & ~srch_grant) == '0));
  a_code_req_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ((srch_code_req & ~srch_grant) == '0));

  // grant drops the cycle after done
  a_grant_ends :
  assert property (@(posedge clk) disable iff (!rst_n) (srch_done != '0) |=> (srch_grant == '0));

  // four-phase acknowledge
  for (genvar ch = 0; ch < NCH; ch++) begin : g_ack
    a_ack_needs_abort :
    assert property (@(posedge clk) disable iff (!rst_n) srch_abort_ack[ch] |-> $past(
        seq_abort[ch]
    ));
    a_ack_follows :
    assert property (@(posedge clk) disable iff (!rst_n) seq_abort[ch] |=> srch_abort_ack[ch]);
    a_no_done_after_abort :
    assert property (@(posedge clk) disable iff (!rst_n) (seq_abort[ch] && srch_grant[ch]) |=> !srch_done[ch]);
  end

  // a run never starts while the previous one still walks the taps
  a_run_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) srch_run_start |-> !srch_run_busy);

  // A run's chip comes at least 26 cycles after the chip before it, as the
  // channel gives them between slews. Only chip 0 of a pass may come early,
  // after the sub-chip slew, and it starts no run.
  localparam int RUN_CHIP_GAP = 26;
  int since_chip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_chip <= RUN_CHIP_GAP;
    else if (srch_chip_strobe) since_chip <= 1;
    else if (since_chip < RUN_CHIP_GAP) since_chip <= since_chip + 1;
  end

  a_run_chip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) srch_run_start |-> since_chip >= RUN_CHIP_GAP)
  else $error("run chip %0d cycles after the chip before it", $sampled(since_chip));

  // normalizer stages never hold two hypotheses at once
  a_normalizer_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(srch_valid_x1 && srch_valid_x2));
  a_rn_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) srch_rn_valid |-> !srch_valid_x1 && !srch_valid_x2);

  // The normalizer reads A, R_N, A(t)^2 and the hypothesis tag straight from
  // their registers, and its first steps read the reference, so nothing of the
  // next chip may reach them before the decision
  a_rn_held :
  assert property (@(posedge clk) disable iff (!rst_n) srch_rn_valid |-> !srch_valid_x3);
  a_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      srch_row_read |-> !srch_rn_valid && !srch_valid_x1 && !srch_valid_x2);
  a_amag_held :
  assert property (@(posedge clk) disable iff (!rst_n || srch_clear)
      srch_run_start |=> !srch_chip_strobe [* 4]);
  a_steps_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(srch_pre_step));
  a_steps_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (srch_rn_valid || srch_valid_x1 || srch_valid_x2 || srch_valid_x3) |-> !srch_pre_run);

  // observations only while a channel is granted
  a_obs_granted :
  assert property (@(posedge clk) disable iff (!rst_n) srch_obs_valid |-> (srch_grant != '0));


  // upset checks: a fault only with the illegal pulse
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (srch_fault != '0) |-> srch_illegal)
  else $error("srch fault without an illegal state");

  a_illegal_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) srch_illegal |=> srch_state == 3'd0)
  else $error("search not idle after an illegal state");

endmodule

module gb_srch_chain_chk (
    input logic clk,
    input logic rst_n,
    input logic srch_rd_req,
    input logic srch_wr_pend,
    input logic srch_ram_block,
    input logic srch_q_valid,
    input logic [1:0] srch_q_count
);

  // one RAM access per cycle, reads and writes never meet
  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(srch_rd_req && srch_wr_pend && !srch_ram_block));

  // at most three segments per cycle reach the chain
  a_group_size :
  assert property (@(posedge clk) disable iff (!rst_n) srch_q_valid |-> (srch_q_count != 2'd0));

endmodule

bind gb_code_search gb_code_search_chk #(
    .NCH(NCH)
) u_gb_code_search_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_srch_req   (seq_srch_req),
    .seq_abort      (seq_abort),
    .srch_grant     (srch_grant),
    .srch_code_req  (srch_code_req),
    .srch_slew_valid(srch_slew_valid),
    .srch_done      (srch_done),
    .srch_abort_ack (srch_abort_ack),
    .srch_obs_valid (srch_obs_valid),
    .srch_run_start (srch_run_start),
    .srch_chip_strobe(srch_chip_strobe),
    .srch_clear     (srch_clear),
    .srch_run_busy  (srch_run_busy),
    .srch_rn_valid  (srch_rn_valid),
    .srch_valid_x1  (srch_valid_x1),
    .srch_valid_x2  (srch_valid_x2),
    .srch_valid_x3  (srch_valid_x3),
    .srch_row_read  (srch_row_read),
    .srch_pre_run   (srch_pre_run),
    .srch_pre_step  (srch_pre_step),
    .srch_illegal   (srch_illegal),
    .srch_fault     (srch_fault),
    .srch_state     (srch_state)
);

bind gb_srch_chain gb_srch_chain_chk u_gb_srch_chain_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .srch_rd_req   (srch_rd_req),
    .srch_wr_pend  (srch_wr_pend),
    .srch_ram_block(srch_ram_block),
    .srch_q_valid  (srch_q_valid),
    .srch_q_count  (srch_q_count)
);
