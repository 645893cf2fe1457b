// Sequencer handshake and output checks
module gb_chan_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic core_abort_ack,
    input logic core_fault,
    input logic reg_weak_en,
    input logic [14:0] reg_sf,
    input logic [2:0] seq_state,
    input logic [1:0] seq_dop_owner,
    input logic seq_fll_req,
    input logic seq_srch_req,
    input logic seq_weak_req,
    input logic seq_half_chip,
    input logic seq_illegal,
    input logic seq_abort,
    input logic seq_chan_clear,
    input logic seq_srst_ack,
    input logic seq_slew_valid,
    input logic [10:0] seq_slew_chips,
    input logic seq_evt_track,
    input logic seq_evt_lock_loss,
    input logic seq_evt_search_fail,
    input logic seq_evt_holdoff,
    input logic seq_dop_set_valid,
    input logic [31:0] seq_dop_set_word,
    input logic [31:0] reg_dop_centre
);

  // state codes as in the shared parameters
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] FREQ_ACQ = 3'd1;
  localparam logic [2:0] CODE_SEARCH = 3'd2;
  localparam logic [2:0] WEAK_SEARCH = 3'd3;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [2:0] HOLDOFF = 3'd6;
  localparam logic [1:0] OWN_NONE = 2'd0;
  localparam logic [1:0] OWN_WEAK = 2'd3;
  localparam logic [14:0] WEAK_SF_MIN = 15'd2046;

  // four-phase abort
  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort && !core_abort_ack |=> seq_abort)
  else $error("abort dropped before its acknowledge");

  a_abort_not_again :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(seq_abort) |-> !seq_abort)
  else $error("abort toggled");

  a_no_request_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_abort || core_abort_ack) |-> !(seq_fll_req || seq_srch_req || seq_weak_req))
  else $error("request raised during the abort handshake");

  a_owner_none_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort |-> seq_dop_owner == OWN_NONE)
  else $error("Doppler owner set during the abort handshake");

  // every attempt starts from the centre word
  a_centre_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_state != $past(
      seq_state
  )) && (seq_state == FREQ_ACQ || seq_state == WEAK_SEARCH) && !$past(
      reg_srst
  ) && ($past(
      seq_state
  ) != TRACK) |-> seq_dop_set_valid && seq_dop_set_word == $past(
      reg_dop_centre
  ))
  else $error("acquisition entered without the Doppler centre set");

  // after a loss of lock in TRACK the word held at the loss is kept
  a_resume_after_track :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_state != $past(
      seq_state
  )) && ($past(
      seq_state
  ) == TRACK) |-> !seq_dop_set_valid)
  else $error("Doppler word set on the way out of TRACK");

  // requests follow the state
  a_fll_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fll_req |-> seq_state == FREQ_ACQ)
  else $error("frequency request outside FREQ_ACQ");

  a_srch_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srch_req |-> seq_state == CODE_SEARCH)
  else $error("search request outside CODE_SEARCH");

  a_weak_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_weak_req |-> seq_state == WEAK_SEARCH)
  else $error("weak request outside WEAK_SEARCH");

  // an illegal state is flagged and gone after one cycle
  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state > HOLDOFF |-> seq_illegal)
  else $error("state code out of range without the illegal flag");

  a_illegal_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_illegal |=> seq_state == IDLE && !seq_illegal)
  else $error("illegal value not returned to IDLE");

  // After an illegal value the channel stays in IDLE until an abort has
  // risen after it, because only the first cycle of an abort cancels a
  // pending slew.
  logic abort_owed;
  logic abort_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_owed   <= 1'b0;
      abort_before <= 1'b0;
    end else begin
      abort_before <= seq_abort;
      if (seq_illegal) abort_owed <= 1'b1;
      else if (seq_abort && !abort_before) abort_owed <= 1'b0;
    end
  end

  a_illegal_fresh_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_owed |-> seq_state == IDLE && !seq_srst_ack)
  else $error("channel left IDLE after an illegal value without a new abort");

  // a lost job restarts the channel through the abort
  a_fault_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_fault && !seq_abort && !core_abort_ack && !seq_chan_clear && !seq_illegal
      && seq_state inside {FREQ_ACQ, CODE_SEARCH, WEAK_SEARCH, PULL_IN, TRACK}
      |=> seq_abort || reg_srst)
  else $error("fault from a shared unit did not abort the channel");

  // weak search only above SF 2,046, with the half-chip grid
  a_weak_entry_sf :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state == WEAK_SEARCH && $past(
      seq_state
  ) != WEAK_SEARCH |-> $past(
      reg_sf
  ) >= WEAK_SF_MIN && $past(
      reg_weak_en
  ))
  else $error("WEAK_SEARCH entered below SF 2,046 or without the weak search");

  a_half_chip_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_half_chip == (seq_state == WEAK_SEARCH))
  else $error("half-chip grid spacing outside WEAK_SEARCH");

  a_weak_owner :
  assert property (@(posedge clk) disable iff (!rst_n) seq_weak_req |-> seq_dop_owner == OWN_WEAK)
  else $error("weak request without the Doppler word");

  // channel clear
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_chan_clear |-> seq_state == IDLE)
  else $error("channel clear outside IDLE");

  a_srst_clears :
  assert property (@(posedge clk) disable iff (!rst_n) reg_srst |=> seq_chan_clear)
  else $error("soft reset did not clear the channel");

  a_srst_ack_clear :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst_ack |-> seq_chan_clear && !seq_abort)
  else $error("soft reset acknowledged outside the clear");

  // events are single pulses
  a_evt_track_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_track |=> !seq_evt_track)
  else $error("track event longer than a cycle");

  a_evt_track_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_track |-> seq_state == TRACK)
  else $error("track event outside TRACK");

  a_evt_loss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_lock_loss |=> !seq_evt_lock_loss)
  else $error("lock loss event longer than a cycle");

  a_evt_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_search_fail |=> !seq_evt_search_fail)
  else $error("search fail event longer than a cycle");

  a_evt_holdoff_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_holdoff |=> !seq_evt_holdoff)
  else $error("holdoff event longer than a cycle");

  // handoff slew within half a code
  a_slew_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_slew_valid |-> ($signed(
      seq_slew_chips
  ) >= -511) && ($signed(
      seq_slew_chips
  ) <= 511))
  else $error("slew outside half a code period");

  c_track :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_track);
  c_weak :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == WEAK_SEARCH);
  c_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) seq_state == PULL_IN);

endmodule

bind gb_chan_seq gb_chan_seq_chk u_chan_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .core_abort_ack(core_abort_ack),
    .core_fault(core_fault),
    .reg_weak_en(reg_weak_en),
    .reg_sf(reg_sf),
    .seq_state(seq_state),
    .seq_dop_owner(seq_dop_owner),
    .seq_fll_req(seq_fll_req),
    .seq_srch_req(seq_srch_req),
    .seq_weak_req(seq_weak_req),
    .seq_half_chip(seq_half_chip),
    .seq_illegal(seq_illegal),
    .seq_abort(seq_abort),
    .seq_chan_clear(seq_chan_clear),
    .seq_srst_ack(seq_srst_ack),
    .seq_slew_valid(seq_slew_valid),
    .seq_slew_chips(seq_slew_chips),
    .seq_evt_track(seq_evt_track),
    .seq_evt_lock_loss(seq_evt_lock_loss),
    .seq_evt_search_fail(seq_evt_search_fail),
    .seq_evt_holdoff(seq_evt_holdoff),
    .seq_dop_set_valid(seq_dop_set_valid),
    .seq_dop_set_word(seq_dop_set_word),
    .reg_dop_centre(reg_dop_centre)
);
