// Telecommand decoder checks: input registers, budget, handshakes, pieces
module gb_tc_dec_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] reg_srst,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] seq_track,
    input logic [NCH-1:0] sym_valid,
    input logic [NCH-1:0] fsy_slot_free,
    input logic [NCH-1:0] fsy_slot_next,
    input logic [NCH-1:0] tc_slot_take,
    input logic tc_fb_req,
    input logic [9:0] tc_fb_addr,
    input logic [31:0] tc_fb_wdata,
    input logic fsy_tc_fb_ack,
    input logic [NCH-1:0] tc_piece_valid,
    input logic [NCH-1:0] tc_piece_slot,
    input logic [NCH*11-1:0] tc_piece_bytes,
    input logic [NCH*32-1:0] tc_piece_status,
    input logic [NCH-1:0] tc_decode,
    input logic [NCH-1:0] tc_evt_cltu,
    input logic [NCH-1:0] tc_evt_cb_ok,
    input logic [NCH-1:0] tc_evt_cb_corr,
    input logic [NCH-1:0] tc_evt_abandon,
    input logic [NCH-1:0] tc_evt_empty,
    input logic [NCH-1:0] tc_abort_ack,
    input logic tc_illegal,
    input logic [NCH-1:0] tc_fault,
    input logic [NCH-1:0] take,
    input logic [NCH-1:0] ctx_ready,
    input logic [NCH-1:0] ctx_cancel,
    input logic [NCH-1:0] ctx_bad,
    input logic [NCH-1:0] ctx_has_slot,
    input logic [NCH-1:0] ctx_slot,
    input logic [NCH*8-1:0] ctx_cb_count,
    input logic job_idle,
    input logic job_start,
    input logic [0:0] job_entry,
    input logic job_new_piece,
    input logic job_commit,
    input logic job_bad
);

  `include "gb_regmap.vh"

  localparam int BUDGET_PLAIN = 131;
  localparam int BUDGET = 150;

  // input register
  for (genvar c = 0; c < NCH; c++) begin : g_input
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !(sym_valid[c] && ctx_ready[c] && !take[c]))
    else $error("channel %0d input register overflow: a bit arrived before the last was taken", c);

    a_take_ready :
    assert property (@(posedge clk) disable iff (!rst_n) take[c] |-> ctx_ready[c] && job_idle)
    else $error("channel %0d bit taken while not ready or during a job", c);
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take))
  else $error("more than one bit taken in a cycle");

  // budget: job cycles without the write waits
  int job_age;
  int job_waits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_age   <= 0;
      job_waits <= 0;
    end else if (job_idle) begin
      job_age   <= 0;
      job_waits <= 0;
    end else begin
      job_age   <= job_age + 1;
      job_waits <= job_waits + int'(tc_fb_req && !fsy_tc_fb_ack);
    end
  end

  a_budget_plain :
  assert property (@(posedge clk) disable iff (!rst_n) !job_idle |-> job_age - job_waits < BUDGET_PLAIN)
  else $error("end work longer than %0d cycles besides %0d waits", BUDGET_PLAIN, job_waits);

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_idle && job_waits <= BUDGET - BUDGET_PLAIN |-> job_age < BUDGET)
  else $error("end work longer than %0d cycles", BUDGET);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_idle)
  else $error("job started while one runs");

  // frame buffer writes
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_fb_req && !fsy_tc_fb_ack |=> (tc_fb_req && $stable(
      tc_fb_addr
  ) && $stable(
      tc_fb_wdata
  )) || ctx_cancel[job_entry] || job_bad)
  else $error("write request changed or fell before it was acknowledged");

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) fsy_tc_fb_ack |-> tc_fb_req)
  else $error("write acknowledged without a request");

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_fb_req |-> tc_fb_addr[8] == (job_new_piece ? fsy_slot_next[job_entry] : ctx_slot[job_entry]))
  else $error("write outside the piece's slot");

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_fb_req && job_new_piece |-> fsy_slot_free[job_entry])
  else $error("write into a new slot that is not free");

  a_write_chan :
  assert property (@(posedge clk) disable iff (!rst_n) tc_fb_req |-> tc_fb_addr[9] == job_entry)
  else $error("write to another channel's slot");

  // writes of each committed codeblock: 2 or 3, the first word at the commit
  int job_writes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_writes <= 0;
    else if (job_idle) job_writes <= 0;
    else job_writes <= job_writes + int'(tc_fb_req && fsy_tc_fb_ack);
  end

  a_commit_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_commit && !ctx_cancel[job_entry] |-> tc_fb_req && fsy_tc_fb_ack &&
      (job_writes == 1 || job_writes == 2) &&
      tc_fb_addr[7:0] == (job_new_piece ? 8'd0 : 8'((7 * int'(ctx_cb_count[job_entry*8+:8])) / 4)))
  else $error("codeblock committed without its writes");

  // illegal values last one cycle
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (tc_fault != '0) |-> tc_illegal)
  else $error("telecommand fault without an illegal value");

  a_illegal_named :
  assert property (@(posedge clk) disable iff (!rst_n) tc_illegal |-> (tc_fault != '0))
  else $error("illegal value without a channel fault");

  for (genvar c = 0; c < NCH; c++) begin : g_chan
    a_legal_after :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_bad[c] |=> !tc_decode[c] && !ctx_has_slot[c])
    else $error("channel %0d context not back in SEARCH after an illegal value", c);

    a_ack :
    assert property (@(posedge clk) disable iff (!rst_n) seq_abort[c] |=> tc_abort_ack[c])
    else $error("channel %0d abort not acknowledged the cycle after", c);

    a_ack_released :
    assert property (@(posedge clk) disable iff (!rst_n) !seq_abort[c] |=> !tc_abort_ack[c])
    else $error("channel %0d abort acknowledgement held after the abort fell", c);

    a_abort_ends :
    assert property (@(posedge clk) disable iff (!rst_n) seq_abort[c] |=> !tc_decode[c] && !ctx_has_slot[c])
    else $error("channel %0d still in a CLTU after an abort", c);

    a_srst_ends :
    assert property (@(posedge clk) disable iff (!rst_n) reg_srst[c] |=> !tc_decode[c] && !ctx_has_slot[c])
    else $error("channel %0d still in a CLTU after a soft reset", c);

    a_ok_in_job :
    assert property (@(posedge clk) disable iff (!rst_n) tc_evt_cb_ok[c] |-> !job_idle && job_entry == c)
    else $error("channel %0d codeblock accepted outside its job", c);

    a_take_free :
    assert property (@(posedge clk) disable iff (!rst_n) tc_slot_take[c] |-> fsy_slot_free[c])
    else $error("channel %0d took a slot that is not free", c);

    // pieces: one offer per slot take, in order, with the counts of the events
    wire [31:0] status = tc_piece_status[c*32+:32];
    wire [7:0] blocks = status[TC_STATUS_CB_LSB+:TC_STATUS_CB_W];
    wire [7:0] corr = status[TC_STATUS_CORR_LSB+:TC_STATUS_CORR_W];
    wire last = status[TC_STATUS_LAST];
    wire [2:0] cause = status[TC_STATUS_CAUSE_LSB+:TC_STATUS_CAUSE_W];
    wire [7:0] open_blocks = ctx_cb_count[c*8+:8];
    int takes, offers, piece_blocks, piece_corr, piece_index, cltu_number;
    longint accepted, delivered, abandoned;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        takes <= 0;
        offers <= 0;
        piece_blocks <= 0;
        piece_corr <= 0;
        piece_index <= 0;
        cltu_number <= -1;
        accepted <= 0;
        delivered <= 0;
        abandoned <= 0;
      end else begin
        takes <= takes + int'(tc_slot_take[c]);
        offers <= offers + int'(tc_piece_valid[c]);
        accepted <= accepted + longint'(tc_evt_cb_ok[c]);
        abandoned <= abandoned + longint'(tc_evt_abandon[c]);
        if (tc_piece_valid[c]) delivered <= delivered + longint'(blocks);
        if (tc_evt_cltu[c]) begin
          cltu_number <= cltu_number + 1;
          piece_index <= 0;
        end
        if (tc_piece_valid[c]) piece_index <= last ? 0 : piece_index + 1;
        if (tc_slot_take[c]) begin
          piece_blocks <= 1;
          piece_corr   <= int'(tc_evt_cb_corr[c]);
        end else if (tc_evt_cb_ok[c] && !tc_evt_abandon[c]) begin
          piece_blocks <= piece_blocks + 1;
          piece_corr   <= piece_corr + int'(tc_evt_cb_corr[c]);
        end
      end
    end

    a_slot_accounting :
    assert property (@(posedge clk) disable iff (!rst_n) (takes - offers) == int'(ctx_has_slot[c]))
    else $error("channel %0d slot takes %0d and offers %0d disagree", c, takes, offers);

    a_block_accounting :
    assert property (@(posedge clk) disable iff (!rst_n)
        accepted == delivered + abandoned + (ctx_has_slot[c] ? longint'(open_blocks) : 0))
    else
      $error(
          "channel %0d accepted codeblocks %0d, delivered %0d, abandoned %0d",
          c,
          accepted,
          delivered,
          abandoned
      );

    a_offer_holds_slot :
    assert property (@(posedge clk) disable iff (!rst_n) tc_piece_valid[c] |-> ctx_has_slot[c] &&
        tc_piece_slot[c] == ctx_slot[c])
    else $error("channel %0d offered a piece without its slot", c);

    a_offer_fields :
    assert property (@(posedge clk) disable iff (!rst_n) tc_piece_valid[c] |->
        status[TC_STATUS_MARK] && !status[TC_STATUS_BUF_ERROR] && status[TC_STATUS_CHAN] == c &&
        blocks >= 1 && blocks <= TC_PIECE_CB_MAX && corr <= blocks &&
        tc_piece_bytes[c*11+:11] == 11'(7 * int'(blocks)) &&
        (last ? cause != TC_END_NONE : (cause == TC_END_NONE && blocks == TC_PIECE_CB_MAX)))
    else $error("channel %0d piece fields inconsistent, status %08x", c, status);

    a_offer_counts :
    assert property (@(posedge clk) disable iff (!rst_n) tc_piece_valid[c] && !tc_illegal |->
        int'(blocks) == piece_blocks && int'(corr) == piece_corr)
    else
      $error(
          "channel %0d piece counts %0d/%0d, events gave %0d/%0d",
          c,
          blocks,
          corr,
          piece_blocks,
          piece_corr
      );

    a_offer_order :
    assert property (@(posedge clk) disable iff (!rst_n) tc_piece_valid[c] |->
        int'(status[TC_STATUS_PIECE_LSB+:TC_STATUS_PIECE_W]) == piece_index % 16 &&
        int'(status[TC_STATUS_CLTU_LSB+:TC_STATUS_CLTU_W]) == cltu_number % 16)
    else $error("channel %0d piece out of order, status %08x", c, status);

    // end causes in their order
    a_srst_cause :
    assert property (@(posedge clk) disable iff (!rst_n) tc_piece_valid[c] && reg_srst[c] |->
        last && cause == TC_END_ABORT)
    else $error("channel %0d piece closed by a soft reset with cause %0d", c, $sampled(cause));

    a_track_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        tc_piece_valid[c] && !reg_srst[c] && !tc_fault[c] && !seq_track[c] |->
        last && cause == TC_END_TRACK_LOSS)
    else $error("channel %0d piece closed by a loss of TRACK with cause %0d", c, $sampled(cause));

    a_abort_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        tc_piece_valid[c] && !reg_srst[c] && !tc_fault[c] && seq_track[c] && seq_abort[c] |->
        last && cause == TC_END_ABORT)
    else $error("channel %0d piece closed by an abort with cause %0d", c, $sampled(cause));

    a_end_search :
    assert property (@(posedge clk) disable iff (!rst_n) (tc_piece_valid[c] && last) || tc_evt_empty[c] ||
        tc_evt_abandon[c] |=> !tc_decode[c] && !ctx_has_slot[c])
    else $error("channel %0d context not in SEARCH after a CLTU end", c);
  end

endmodule
