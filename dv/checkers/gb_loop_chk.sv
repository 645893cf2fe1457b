// Loop processor checks
module gb_loop_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] hold_valid_q,
    input logic [NCH-1:0] raw_valid_q,
    input logic [NCH-1:0] capture,
    input logic fill_busy_q,
    input logic [NCH-1:0] trk_dump_valid,
    input logic [NCH-1:0] trk_dump_half,
    input logic [NCH-1:0] raw_half_q,
    input logic [NCH-1:0] active_now,
    input logic [((NCH > 1) ? $clog2(NCH) : 1)-1:0] pick_ch,
    input logic [7:0] pick_count,
    input logic pick_half,
    input logic pick_ends,
    input logic job_half_q,
    input logic job_end_q,
    input logic job_aid_q,
    input logic [4:0] step_q,
    input logic signed [15:0] w_ei_q,
    input logic signed [15:0] w_eq_q,
    input logic signed [15:0] w_li_q,
    input logic signed [15:0] w_lq_q,
    input logic signed [41:0] job_se,
    input logic signed [41:0] job_sl,
    input logic signed [41:0] job_power,
    input logic [4:0] err_shift,
    input logic [6:0] code_shift_q,
    input logic cancel,
    input logic [((NCH > 1) ? $clog2(NCH) : 1)-1:0] job_ch_q,
    input logic [NCH*24-1:0] trk_early_i,
    input logic [NCH*24-1:0] trk_early_q,
    input logic [NCH*24-1:0] trk_prompt_i,
    input logic [NCH*24-1:0] trk_prompt_q,
    input logic [NCH*24-1:0] trk_late_i,
    input logic [NCH*24-1:0] trk_late_q,
    input logic [((NCH > 1) ? $clog2(NCH) : 1)-1:0] fill_ch_q,
    input logic start_dump,
    input logic [NCH-1:0] pick_onehot,
    input logic busy_q,
    input logic start,
    input logic [NCH-1:0] loop_dop_wr_valid,
    input logic [NCH-1:0] loop_code_valid,
    input logic [NCH-1:0] loop_abort_ack,
    input logic [NCH-1:0] active_q,
    input logic [NCH-1:0] dump_seen_q,
    input logic [NCH-1:0] loop_code_lock,
    input logic [NCH-1:0] loop_carr_lock,
    input logic loop_illegal,
    input logic [NCH-1:0] loop_fault
);

  for (genvar c = 0; c < NCH; c++) begin : g_ch
    // the tracking unit's outputs are the second entry, so a dump must not
    // arrive while the previous one still waits there
    a_hold_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) capture[c] |-> !raw_valid_q[c])
    else $error("loop dump overwritten before it was scaled into the holding register, channel %0d", c);

    // a waiting dump is read from the tracking unit's outputs, which must
    // hold it until the next dump
    a_waiting_dump_held :
    assert property (@(posedge clk) disable iff (!rst_n) raw_valid_q[c] && $past(
        raw_valid_q[c]
    ) && !trk_dump_valid[c] |-> $stable(
        {
          trk_early_i[c*24+:24],
          trk_early_q[c*24+:24],
          trk_prompt_i[c*24+:24],
          trk_prompt_q[c*24+:24],
          trk_late_i[c*24+:24],
          trk_late_q[c*24+:24]
        }
    ))
    else $error("loop dump sums changed while the dump waited, channel %0d", c);

    a_fill_needs_free_hold :
    assert property (@(posedge clk) disable iff (!rst_n) fill_busy_q && fill_ch_q == c |-> !hold_valid_q[c] && raw_valid_q[c])
    else $error("loop fill into a holding register in use, channel %0d", c);

    a_no_write_in_abort :
    assert property (@(posedge clk) disable iff (!rst_n) seq_abort[c] |-> !loop_dop_wr_valid[c] && !loop_code_valid[c])
    else $error("loop write during abort, channel %0d", c);

    a_ack_follows :
    assert property (@(posedge clk) disable iff (!rst_n) loop_abort_ack[c] == $past(seq_abort[c]))
    else $error("loop abort acknowledge out of step, channel %0d", c);

    a_lock_clear_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) !active_q[c] |-> !loop_code_lock[c] && !loop_carr_lock[c])
    else $error("loop lock bit set on an inactive channel, channel %0d", c);

    // discard after activation
    a_seen_active :
    assert property (@(posedge clk) disable iff (!rst_n) dump_seen_q[c] |-> active_q[c])
    else $error("loop first-dump flag set on an inactive channel, channel %0d", c);

    a_first_dump_dropped :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(hold_valid_q[c]) |-> $past(dump_seen_q[c]))
    else $error("loop took the first dump after activation, channel %0d", c);
  end

  // Half dumps: counted in no interval, never replaced before they are moved,
  // and marking their interval for the finer code shift
  logic [7:0] used_count[NCH];
  logic [NCH-1:0] marked;
  logic [NCH-1:0] whole_seen;
  logic [NCH-1:0] taken;

  assign taken = trk_dump_valid & active_now & active_q;

  wire interval_end = busy_q && !job_aid_q && job_end_q && step_q == 5'd24 && !cancel && !loop_illegal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCH; c++) used_count[c] <= '0;
      marked <= '0;
      whole_seen <= '0;
    end else begin
      if (start_dump) begin
        if (pick_half) marked[pick_ch] <= 1'b1;
        else used_count[pick_ch] <= pick_ends ? 8'd0 : used_count[pick_ch] + 8'd1;
      end
      if (interval_end) marked[job_ch_q] <= 1'b0;
      for (int c = 0; c < NCH; c++) begin
        if (taken[c] && !trk_dump_half[c]) whole_seen[c] <= 1'b1;
        if (!active_now[c] || !active_q[c]) begin
          used_count[c] <= '0;
          marked[c] <= 1'b0;
          whole_seen[c] <= 1'b0;
        end
      end
    end
  end

  a_half_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) start_dump |-> pick_count == used_count[pick_ch])
  else $error("loop interval count %0d, expected %0d, channel %0d", pick_count, used_count[pick_ch], pick_ch);

  a_half_ends_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && job_half_q |-> !job_end_q && step_q <= 5'd5)
  else $error("half-dump job runs past the early and late steps");

  // Every dump, half or whole, adds its early and late powers once. The
  // engine's operands stay put through the job, and the job's channel is
  // still selected in the cycle after the late powers are added.
  logic signed [41:0] se_before;
  logic signed [41:0] sl_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_before <= '0;
      sl_before <= '0;
    end else if (busy_q && !job_aid_q && step_q == 5'd1) begin
      se_before <= job_se;
      sl_before <= job_sl;
    end
  end

  function automatic longint power_of(logic signed [15:0] a, logic signed [15:0] b);
    return longint'(a) * longint'(a) + longint'(b) * longint'(b);
  endfunction

  a_edge_powers_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !job_aid_q && step_q == 5'd5 && !cancel && !loop_illegal |=>
      longint'(job_se) == longint'(se_before) + power_of(w_ei_q, w_eq_q) &&
      longint'(job_sl) == longint'(sl_before) + power_of(w_li_q, w_lq_q))
  else $error("loop early or late sum off after a %s dump", job_half_q ? "half" : "whole");

  // Code shift at an interval end: the carrier's in a marked interval, one
  // bit coarser otherwise
  function automatic int bit_length(logic signed [41:0] value);
    int length = 0;
    for (int k = 0; k < 41; k++) if (value[k]) length = k + 1;
    return length;
  endfunction

  function automatic int code_shift_due(logic signed [41:0] power, logic [4:0] shift, logic fine);
    int s = bit_length(power) + int'(shift) - (fine ? 23 : 22);
    return (s > 0) ? s : 0;
  endfunction

  a_code_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !job_aid_q && job_end_q && step_q == 5'd13 && !loop_illegal |->
      int'(code_shift_q) == code_shift_due(job_power, err_shift, marked[job_ch_q]))
  else $error("loop code shift %0d, expected %0d (interval %smarked), channel %0d", code_shift_q,
              code_shift_due(job_power, err_shift, marked[job_ch_q]), marked[job_ch_q] ? "" : "not ",
              job_ch_q);

  c_marked_end :
  cover property (@(posedge clk) disable iff (!rst_n) interval_end && marked[job_ch_q]);

  // Dumps are dropped after activation up to the first whole one
  for (genvar c = 0; c < NCH; c++) begin : g_discard
    a_discard_to_whole :
    assert property (@(posedge clk) disable iff (!rst_n) capture[c] == (taken[c] && whole_seen[c]))
    else $error("loop %s a dump %s the first whole dump after activation, channel %0d",
                capture[c] ? "took" : "dropped", whole_seen[c] ? "after" : "up to", c);
  end

  for (genvar c = 0; c < NCH; c++) begin : g_half
    a_half_flag_with_dump :
    assert property (@(posedge clk) disable iff (!rst_n) trk_dump_half[c] |-> trk_dump_valid[c])
    else $error("half dump flag without a dump, channel %0d", c);

    a_half_kept :
    assert property (@(posedge clk) disable iff (!rst_n) capture[c] |-> !(raw_valid_q[c] && raw_half_q[c]))
    else $error("half dump replaced before it was moved, channel %0d", c);

    c_half_job :
    cover property (@(posedge clk) disable iff (!rst_n) start_dump && pick_half && pick_ch == c);
  end

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q)
  else $error("job started while the engine is busy");


  // upset checks: a fault only with the illegal pulse
  a_fault_with_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (loop_fault != '0) |-> loop_illegal)
  else $error("loop fault without an illegal state");

  a_illegal_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) loop_illegal |=> !busy_q)
  else $error("loop engine busy after an illegal state");

endmodule

bind gb_loop gb_loop_chk #(
    .NCH(NCH)
) u_loop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_abort(seq_abort),
    .hold_valid_q(hold_valid_q),
    .raw_valid_q(raw_valid_q),
    .capture(capture),
    .fill_busy_q(fill_busy_q),
    .trk_dump_valid(trk_dump_valid),
    .trk_dump_half(trk_dump_half),
    .raw_half_q(raw_half_q),
    .active_now(active_now),
    .pick_ch(pick_ch),
    .pick_count(pick_count),
    .pick_half(pick_half),
    .pick_ends(pick_ends),
    .job_half_q(job_half_q),
    .job_end_q(job_end_q),
    .job_aid_q(job_aid_q),
    .step_q(step_q),
    .w_ei_q(w_ei_q),
    .w_eq_q(w_eq_q),
    .w_li_q(w_li_q),
    .w_lq_q(w_lq_q),
    .job_se(job_se),
    .job_sl(job_sl),
    .job_power(job_power),
    .err_shift(err_shift),
    .code_shift_q(u_err.code_shift_q),
    .cancel(cancel),
    .job_ch_q(job_ch_q),
    .trk_early_i(trk_early_i),
    .trk_early_q(trk_early_q),
    .trk_prompt_i(trk_prompt_i),
    .trk_prompt_q(trk_prompt_q),
    .trk_late_i(trk_late_i),
    .trk_late_q(trk_late_q),
    .fill_ch_q(fill_ch_q),
    .start_dump(start_dump),
    .pick_onehot(pick_onehot),
    .busy_q(busy_q),
    .start(start),
    .loop_dop_wr_valid(loop_dop_wr_valid),
    .loop_code_valid(loop_code_valid),
    .loop_abort_ack(loop_abort_ack),
    .active_q(active_q),
    .dump_seen_q(dump_seen_q),
    .loop_code_lock(loop_code_lock),
    .loop_carr_lock(loop_carr_lock),
    .loop_illegal(loop_illegal),
    .loop_fault(loop_fault)
);
