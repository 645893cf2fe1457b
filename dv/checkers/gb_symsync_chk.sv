// Symbol sync timing checks
module gb_symsync_chk (
    input logic clk,
    input logic rst_n,
    input logic trk_desp_valid,
    input logic restart,
    input logic [14:0] sf,
    input logic [2:0] seq_state,
    input logic [10:0] reg_frame_len,
    input logic [3:0] reg_resync,
    input logic fsy_lock,
    input logic sym_boundary,
    input logic sym_valid,
    input logic sym_lock,
    input logic sym_resync,
    input logic search_clear,
    input logic level_done,
    input logic search_chip,
    input logic [2:0] decide_q,
    input logic slot_end_s1,
    input logic [14:0] edge_last_q,
    input logic [175:0] hist_q
);

  localparam logic [2:0] TRACK = 3'd5;

  // chips at least four cycles apart, as the tracking channel gives them
  a_chip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) trk_desp_valid |-> !$past(
      trk_desp_valid, 1
  ) && !$past(
      trk_desp_valid, 2
  ) && !$past(
      trk_desp_valid, 3
  ))
  else $error("despread chips closer than 4 cycles");

  a_boundary_after_chip :
  assert property (@(posedge clk) disable iff (!rst_n) sym_boundary |-> $past(trk_desp_valid))
  else $error("boundary not in the cycle after a chip");

  a_boundary_not_with_chip :
  assert property (@(posedge clk) disable iff (!rst_n) sym_boundary |-> !trk_desp_valid)
  else $error("boundary in the cycle of a chip");

  a_valid_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> $past(sym_boundary))
  else $error("soft symbol without a boundary");

  a_valid_needs_lock :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> $past(sym_lock, 2))
  else $error("soft symbol before symbol lock");

  // A symbol lasts at most 2 SF - 1 chips, also when the SF changes without
  // a restart
  int   symbol_chips;
  logic [14:0] sf_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_chips <= 0;
      sf_before <= '0;
    end else begin
      sf_before <= sf;
      if (restart || sf != sf_before || sym_boundary) symbol_chips <= 0;
      else if (trk_desp_valid) symbol_chips <= symbol_chips + 1;
    end
  end

  a_sf_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) sf >= 15'd12 && sf <= 15'd30690)
  else $error("SF outside 12 to 30,690");

  a_boundary_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_desp_valid && !restart && sf == sf_before |-> symbol_chips < 2 * int'(sf) - 1)
  else $error("no boundary within 2 SF - 1 chips");

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sym_lock));

  // Edge decision: 20 cycles after the level's last chip, one cycle of the
  // last count and 19 of scan and arithmetic, unless a restart, the hold or
  // the recovery clears it.
  localparam logic [2:0] DECIDE_IDLE = 3'd0;
  localparam logic [2:0] DECIDE_WRAP = 3'd2;
  localparam logic [2:0] DECIDE_APPLY = 3'd4;
  logic deciding;

  assign deciding = decide_q != DECIDE_IDLE;

  a_decide_length :
  assert property (@(posedge clk) disable iff (!rst_n || search_clear)
      level_done |=> deciding [* 19] ##1 !deciding)
  else $error("edge decision not 20 cycles long");

  a_decide_start :
  assert property (@(posedge clk) disable iff (!rst_n) deciding && !$past(deciding) |-> $past(level_done))
  else $error("edge decision without the end of a level");

  a_level_end_no_search :
  assert property (@(posedge clk) disable iff (!rst_n) level_done |-> !search_chip)
  else $error("chip taken by the edge search as its level ended");

  a_decide_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) deciding |-> !slot_end_s1)
  else $error("histogram count during an edge decision");

  a_decide_hist_empty :
  assert property (@(posedge clk) disable iff (!rst_n) decide_q == DECIDE_WRAP |-> hist_q == '0)
  else $error("histogram not empty after the scan");

  a_edge_from_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_last_q != $past(edge_last_q) |-> $past(decide_q == DECIDE_APPLY || search_clear))
  else $error("edge moved outside a decision");

  a_lock_from_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sym_lock) |-> $past(decide_q == DECIDE_APPLY))
  else $error("symbol lock set outside a decision");

  c_chip_in_decision :
  cover property (@(posedge clk) disable iff (!rst_n) deciding && trk_desp_valid);

  c_decision_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) deciding && search_clear);

  // Recovery: the pulse follows the R * P-th symbol sent in an unbroken run
  // of counted cycles. The run is counted here as one number. A change of the
  // frame word without a restart turns the exact check off until the next
  // held cycle, because the design then ends a period at the next symbol.
  int run_symbols;
  logic exact;
  logic due_q;
  logic check_q;
  logic [10:0] len_before;
  logic [3:0] resync_before;
  int frame_len;
  int limit;
  logic held;
  logic exact_now;

  always_comb begin
    frame_len = reg_frame_len < 11'd8 ? 8 : reg_frame_len > 11'd1024 ? 1024 : int'(reg_frame_len);
    limit = int'(reg_resync) * (16 * frame_len + 64);
    held = reg_resync == 0 || seq_state != TRACK || !sym_lock || fsy_lock || restart || sym_resync;
    exact_now = held || (exact && reg_frame_len == len_before && reg_resync == resync_before);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_symbols <= 0;
      exact <= 1'b1;
      due_q <= 1'b0;
      check_q <= 1'b0;
      len_before <= '0;
      resync_before <= '0;
    end else begin
      len_before <= reg_frame_len;
      resync_before <= reg_resync;
      due_q <= !held && sym_valid && run_symbols + 1 == limit;
      check_q <= exact_now;
      exact <= exact_now;
      if (held) run_symbols <= 0;
      else if (sym_valid) run_symbols <= run_symbols + 1;
    end
  end

  a_resync_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) check_q |-> sym_resync == due_q)
  else $error("recovery pulse %0d, expected %0d", $sampled(sym_resync), $sampled(due_q));

  a_resync_after_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) sym_resync |-> $past(
      sym_valid
  ) && $past(
      seq_state == TRACK
  ) && !$past(
      fsy_lock
  ) && $past(
      reg_resync != 0
  ))
  else $error("recovery pulse without a counted symbol before it");

  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sym_resync |=> !sym_resync && !sym_lock)
  else $error("recovery pulse longer than a cycle or symbol lock kept");

  a_resync_no_chip :
  assert property (@(posedge clk) disable iff (!rst_n) sym_resync |-> !trk_desp_valid)
  else $error("chip in the cycle of the recovery pulse");

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_n) sym_resync);

endmodule

bind gb_symsync gb_symsync_chk u_symsync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_desp_valid(trk_desp_valid),
    .restart(restart),
    .sf(sf),
    .seq_state(seq_state),
    .reg_frame_len(reg_frame_len),
    .reg_resync(reg_resync),
    .fsy_lock(fsy_lock),
    .sym_boundary(sym_boundary),
    .sym_valid(sym_valid),
    .sym_lock(sym_lock),
    .sym_resync(sym_resync),
    .search_clear(restart | search_drop),
    .level_done(level_done),
    .search_chip(search_chip),
    .decide_q(decide_q),
    .slot_end_s1(slot_end_s1),
    .edge_last_q(edge_last_q),
    .hist_q(176'(hist_q))
);
