// Channel sequencer. It walks one channel from frequency acquisition through
// the code or weak search and pull-in to tracking, and back to acquisition on
// loss of lock, with a limit on every state that waits. Leaving a state that
// holds a shared job runs the four-phase abort handshake first, and the new
// state raises no request until the handshake is over. An illegal state or
// handshake value, or a job lost by a shared unit, restarts the channel
// through the same handshake.
module gb_chan_seq #(
    parameter WEAK_EN = 1,
    parameter TICK_LOG2 = 20,
    parameter WEAK_TICK_LOG2 = 24
) (
    input wire clk,
    input wire rst_n,
    input wire reg_enable,
    input wire reg_srst,
    input wire [1:0] reg_acq_sel,
    input wire reg_weak_fallback,
    input wire reg_weak_en,
    input wire [14:0] reg_sf,
    input wire [3:0] reg_fll_lock_count,
    input wire [7:0] reg_fll_update_limit,
    input wire [31:0] reg_limits,
    input wire [31:0] reg_dop_centre,
    input wire core_abort_ack,
    input wire core_fault,
    input wire fqa_upd_valid,
    input wire fqa_upd_in_bound,
    input wire srch_grant,
    input wire srch_slew_valid,
    input wire [7:0] srch_slew_frac,
    input wire srch_done,
    input wire srch_found,
    input wire [9:0] srch_target_chip,
    input wire [7:0] srch_target_frac,
    input wire weak_grant,
    input wire weak_done,
    input wire weak_found,
    input wire [9:0] weak_target_chip,
    input wire [7:0] weak_target_frac,
    input wire [31:0] weak_dop_word,
    input wire [9:0] trk_code_chip,
    input wire [31:0] trk_code_frac,
    input wire loop_code_lock,
    input wire loop_carr_lock,
    output wire [2:0] seq_state,
    output wire [1:0] seq_dop_owner,
    output wire seq_fll_req,
    output wire seq_srch_req,
    output wire seq_weak_req,
    output wire seq_half_chip,
    output wire seq_abort,
    output wire seq_chan_clear,
    output wire seq_slew_valid,
    output wire [10:0] seq_slew_chips,
    output wire [7:0] seq_slew_frac,
    output wire seq_dop_set_valid,
    output wire [31:0] seq_dop_set_word,
    output wire seq_freq_lock,
    output wire seq_search_fail,
    output wire seq_srst_ack,
    output wire seq_evt_track,
    output wire seq_evt_lock_loss,
    output wire seq_evt_search_fail,
    output wire seq_evt_holdoff,
    output wire seq_illegal
);

  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam STATE_W = GB_SEQ_W;
  localparam OWN_W = GB_DOP_OWN_W;
  localparam CHIP_W = GB_CHIP_W;
  localparam SLEW_FRAC_W = GB_SLEW_FRAC_W;
  localparam SLEW_CHIPS_W = 11;
  localparam DOP_W = GB_DOP_W;
  localparam COUNT_W = LIMIT_W + 1;
  localparam LOCK_COUNT_W = FLL_LOCK_COUNT_W + 1;
  localparam TICK_MAX = (WEAK_TICK_LOG2 > TICK_LOG2) ? WEAK_TICK_LOG2 : TICK_LOG2;
  localparam STALL_W = 21;
  localparam TIMER_W = TICK_MAX + COUNT_W;

  // code wrap in chips
  localparam [SLEW_CHIPS_W-1:0] CODE_CHIPS = GB_CODE_LEN;
  localparam [SLEW_CHIPS_W-1:0] HALF_CODE = GB_CODE_LEN / 2;

  // job groups
  localparam GROUP_W = 3;
  localparam [GROUP_W-1:0] GROUP_NONE = 3'd0;
  localparam [GROUP_W-1:0] GROUP_FLL = 3'd1;
  localparam [GROUP_W-1:0] GROUP_SRCH = 3'd2;
  localparam [GROUP_W-1:0] GROUP_WEAK = 3'd3;
  localparam [GROUP_W-1:0] GROUP_LOOP = 3'd4;

  // abort handshake
  localparam HS_W = 2;
  localparam [HS_W-1:0] HS_IDLE = 2'd0;
  localparam [HS_W-1:0] HS_RAISE = 2'd1;
  localparam [HS_W-1:0] HS_FALL = 2'd2;

  localparam WEAK_ON = (WEAK_EN != 0);
  localparam [GB_SF_W-1:0] WEAK_SF_MIN = 15'd2046;

  // The weak request waits this many cycles after the handshake, so that the
  // half-chip grid spacing has reached the early chips first.
  localparam [TIMER_W-1:0] WEAK_SETTLE = 16;

  function [GROUP_W-1:0] group_of;
    input [STATE_W-1:0] state;
    begin
      case (state)
        GB_SEQ_FREQ_ACQ: group_of = GROUP_FLL;
        GB_SEQ_CODE_SEARCH: group_of = GROUP_SRCH;
        GB_SEQ_WEAK_SEARCH: group_of = GROUP_WEAK;
        GB_SEQ_PULL_IN, GB_SEQ_TRACK: group_of = GROUP_LOOP;
        default: group_of = GROUP_NONE;
      endcase
    end
  endfunction

  reg [STATE_W-1:0] state_q;
  reg [HS_W-1:0] hs_q;
  reg rerun_q;
  reg clear_q;
  reg [TIMER_W-1:0] timer_q;
  reg [COUNT_W-1:0] update_count_q;
  reg [LOCK_COUNT_W-1:0] bound_count_q;
  reg [COUNT_W-1:0] fail_count_q;
  reg last_weak_q;
  reg freq_lock_q;
  reg search_fail_q;
  reg evt_track_q;
  reg evt_lock_loss_q;
  reg [9:0] chip_q;
  reg [STALL_W-1:0] stall_q;
  reg evt_search_fail_q;
  reg evt_holdoff_q;
  reg slew_valid_q;
  reg [SLEW_CHIPS_W-1:0] slew_chips_q;
  reg [SLEW_FRAC_W-1:0] slew_frac_q;
  reg dop_set_valid_q;
  reg [DOP_W-1:0] dop_set_word_q;

  wire hs_idle = (hs_q == HS_IDLE);
  wire active = hs_idle & ~clear_q;

  // legal-value check
  wire state_bad = (state_q > GB_SEQ_HOLDOFF);
  wire hs_bad = (hs_q != HS_IDLE) && (hs_q != HS_RAISE) && (hs_q != HS_FALL);
  wire seq_bad = state_bad | hs_bad;

  // limits, zero counts as 256
  wire [COUNT_W-1:0] limit_pull_in = {
    (reg_limits[LIMIT_PULL_IN_LSB+:LIMIT_W] == 0), reg_limits[LIMIT_PULL_IN_LSB+:LIMIT_W]
  };
  wire [COUNT_W-1:0] limit_holdoff = {
    (reg_limits[LIMIT_HOLDOFF_LSB+:LIMIT_W] == 0), reg_limits[LIMIT_HOLDOFF_LSB+:LIMIT_W]
  };
  wire [COUNT_W-1:0] limit_searches = {
    (reg_limits[LIMIT_SEARCHES_LSB+:LIMIT_W] == 0), reg_limits[LIMIT_SEARCHES_LSB+:LIMIT_W]
  };
  wire [COUNT_W-1:0] limit_weak = {
    (reg_limits[LIMIT_WEAK_LSB+:LIMIT_W] == 0), reg_limits[LIMIT_WEAK_LSB+:LIMIT_W]
  };
  wire [COUNT_W-1:0] update_limit = {(reg_fll_update_limit == 0), reg_fll_update_limit};
  wire [LOCK_COUNT_W-1:0] lock_count = {(reg_fll_lock_count == 0), reg_fll_lock_count};

  // state timer
  wire [TIMER_W-1:0] timer_next = timer_q + 1'b1;
  wire [TIMER_W-1:0] pull_in_end = {{(TIMER_W - COUNT_W) {1'b0}}, limit_pull_in} << TICK_LOG2;
  wire [TIMER_W-1:0] holdoff_end = {{(TIMER_W - COUNT_W) {1'b0}}, limit_holdoff} << TICK_LOG2;
  wire [TIMER_W-1:0] weak_end = {{(TIMER_W - COUNT_W) {1'b0}}, limit_weak} << WEAK_TICK_LOG2;

  // A code rate of 0 stops the chips, and with them the dumps and the lock
  // detectors, so TRACK would never end. A code phase that has not moved for
  // 2^20 cycles counts as a loss of lock.
  wire code_stalled = stall_q[STALL_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_q  <= 10'd0;
      stall_q <= {STALL_W{1'b0}};
    end else begin
      chip_q <= trk_code_chip;
      if ((state_q != GB_SEQ_TRACK) || (trk_code_chip != chip_q)) begin
        stall_q <= {STALL_W{1'b0}};
      end else if (!code_stalled) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  // The weak search is open only in a build that has it and at an active SF
  // of 2,046 or more. Otherwise every route into it takes the N-segment path.
  wire weak_ok = WEAK_ON && reg_weak_en && (reg_sf >= WEAK_SF_MIN);
  wire weak_fallback = weak_ok && reg_weak_fallback;

  // reacquisition path
  wire select_weak = weak_ok && (reg_acq_sel == ACQ_SEL_WEAK);
  reg [STATE_W-1:0] reacq_state;
  always @(*) begin
    case (reg_acq_sel)
      ACQ_SEL_LAST: reacq_state = (weak_ok && last_weak_q) ? GB_SEQ_WEAK_SEARCH : GB_SEQ_FREQ_ACQ;
      ACQ_SEL_WEAK: reacq_state = weak_ok ? GB_SEQ_WEAK_SEARCH : GB_SEQ_FREQ_ACQ;
      default: reacq_state = GB_SEQ_FREQ_ACQ;
    endcase
  end

  // handoff slew
  // The NCO already sits at the fraction the search passes found, so the
  // handoff moves whole chips only. The target fraction is added as an offset
  // from there (0 from the N-segment search).
  reg [CHIP_W-1:0] target_chip;
  reg [SLEW_FRAC_W-1:0] target_frac;
  always @(*) begin
    if (state_q == GB_SEQ_WEAK_SEARCH) begin
      target_chip = weak_target_chip;
      target_frac = weak_target_frac;
    end else begin
      target_chip = srch_target_chip;
      target_frac = srch_target_frac;
    end
  end
  wire [SLEW_CHIPS_W-1:0] chip_diff = {1'b0, target_chip} - {1'b0, trk_code_chip};
  wire chip_diff_high = ~chip_diff[SLEW_CHIPS_W-1] & (chip_diff > HALF_CODE);
  wire chip_diff_low = chip_diff[SLEW_CHIPS_W-1] & ((-chip_diff) > HALF_CODE);
  reg [SLEW_CHIPS_W-1:0] slew_chips;
  always @(*) begin
    if (chip_diff_high) slew_chips = chip_diff - CODE_CHIPS;
    else if (chip_diff_low) slew_chips = chip_diff + CODE_CHIPS;
    else slew_chips = chip_diff;
  end

  // transition decision
  reg [STATE_W-1:0] next_state;
  reg take;
  reg next_evt_track;
  reg next_evt_lock_loss;
  reg next_evt_search_fail;
  reg next_evt_holdoff;
  reg handoff;
  reg handoff_weak;
  reg search_failed;
  reg search_passed;
  reg freq_locked;
  reg restart;
  wire both_locks = loop_code_lock & loop_carr_lock;
  wire [LOCK_COUNT_W-1:0] bound_count_next = fqa_upd_in_bound ? bound_count_q + 1'b1 : {LOCK_COUNT_W{1'b0}};
  wire [COUNT_W-1:0] update_count_next = update_count_q + 1'b1;
  wire [COUNT_W-1:0] fail_count_next = fail_count_q + 1'b1;

  always @(*) begin
    next_state = state_q;
    take = 1'b0;
    next_evt_track = 1'b0;
    next_evt_lock_loss = 1'b0;
    next_evt_search_fail = 1'b0;
    next_evt_holdoff = 1'b0;
    handoff = 1'b0;
    handoff_weak = 1'b0;
    search_failed = 1'b0;
    search_passed = 1'b0;
    freq_locked = 1'b0;
    restart = 1'b0;
    if (active) begin
      if (!reg_enable) begin
        if (state_q != GB_SEQ_IDLE) begin
          next_state = GB_SEQ_IDLE;
          take = 1'b1;
        end
      end else if (core_fault && (group_of(state_q) != GROUP_NONE)) begin
        // a shared unit dropped the job, so restart as after a loss of lock
        take = 1'b1;
        restart = 1'b1;
        next_state = reacq_state;
        next_evt_lock_loss = (group_of(state_q) == GROUP_LOOP);
      end else begin
        case (state_q)
          GB_SEQ_IDLE: begin
            next_state = GB_SEQ_FREQ_ACQ;
            take = 1'b1;
          end
          GB_SEQ_FREQ_ACQ: begin
            if (fqa_upd_valid) begin
              if (bound_count_next == lock_count) begin
                next_state = select_weak ? GB_SEQ_WEAK_SEARCH : GB_SEQ_CODE_SEARCH;
                take = 1'b1;
                freq_locked = 1'b1;
              end else if (update_count_next == update_limit) begin
                take = 1'b1;
                if (weak_fallback) begin
                  next_state = GB_SEQ_WEAK_SEARCH;
                end else begin
                  next_state = GB_SEQ_HOLDOFF;
                  next_evt_holdoff = 1'b1;
                end
              end
            end
          end
          GB_SEQ_CODE_SEARCH: begin
            if (srch_done) begin
              take = 1'b1;
              if (srch_found) begin
                next_state = GB_SEQ_PULL_IN;
                handoff = 1'b1;
                search_passed = 1'b1;
              end else begin
                search_failed = 1'b1;
                next_evt_search_fail = 1'b1;
                if (weak_fallback) begin
                  next_state = GB_SEQ_WEAK_SEARCH;
                end else if (fail_count_next == limit_searches) begin
                  next_state = GB_SEQ_HOLDOFF;
                  next_evt_holdoff = 1'b1;
                end else begin
                  next_state = GB_SEQ_FREQ_ACQ;
                end
              end
            end
          end
          GB_SEQ_WEAK_SEARCH: begin
            if (weak_done) begin
              take = 1'b1;
              if (weak_found) begin
                next_state = GB_SEQ_PULL_IN;
                handoff = 1'b1;
                handoff_weak = 1'b1;
                search_passed = 1'b1;
              end else begin
                next_state = GB_SEQ_HOLDOFF;
                next_evt_search_fail = 1'b1;
                next_evt_holdoff = 1'b1;
                search_failed = 1'b1;
              end
            end else if (timer_next == weak_end) begin
              take = 1'b1;
              next_state = GB_SEQ_HOLDOFF;
              next_evt_holdoff = 1'b1;
            end
          end
          GB_SEQ_PULL_IN: begin
            if (both_locks) begin
              take = 1'b1;
              next_state = GB_SEQ_TRACK;
              next_evt_track = 1'b1;
            end else if (timer_next == pull_in_end) begin
              take = 1'b1;
              next_state = reacq_state;
              next_evt_lock_loss = 1'b1;
            end
          end
          GB_SEQ_TRACK: begin
            if (!both_locks || code_stalled) begin
              take = 1'b1;
              next_state = reacq_state;
              next_evt_lock_loss = 1'b1;
            end
          end
          GB_SEQ_HOLDOFF: begin
            if (timer_next == holdoff_end) begin
              take = 1'b1;
              next_state = select_weak ? GB_SEQ_WEAK_SEARCH : GB_SEQ_FREQ_ACQ;
            end
          end
          default: begin
            take = 1'b1;
            next_state = GB_SEQ_IDLE;
          end
        endcase
      end
    end
  end

  // Every attempt starts from the centre word, except the first one after a
  // loss of lock in TRACK, which resumes from the word held at the loss.
  wire centre_set = take && (state_q != GB_SEQ_TRACK) &&
      ((next_state == GB_SEQ_FREQ_ACQ) || (next_state == GB_SEQ_WEAK_SEARCH));

  wire [GROUP_W-1:0] group_now = group_of(state_q);
  wire leave_job = ((group_now != GROUP_NONE) && (group_of(next_state) != group_now)) || restart;

  // state, handshake and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GB_SEQ_IDLE;
      hs_q <= HS_IDLE;
      rerun_q <= 1'b0;
      clear_q <= 1'b0;
      timer_q <= {TIMER_W{1'b0}};
      update_count_q <= {COUNT_W{1'b0}};
      bound_count_q <= {LOCK_COUNT_W{1'b0}};
      fail_count_q <= {COUNT_W{1'b0}};
      last_weak_q <= 1'b0;
      freq_lock_q <= 1'b0;
      search_fail_q <= 1'b0;
    end else if (seq_bad) begin
      // Back to IDLE through an abort that rises after the illegal value,
      // because only the first cycle of an abort cancels a pending slew. A
      // handshake already under way is finished first and then run again.
      state_q <= GB_SEQ_IDLE;
      if (core_abort_ack) begin
        hs_q <= HS_FALL;
        rerun_q <= 1'b1;
      end else begin
        hs_q <= HS_RAISE;
        rerun_q <= (hs_q == HS_RAISE);
      end
      timer_q <= {TIMER_W{1'b0}};
      update_count_q <= {COUNT_W{1'b0}};
      bound_count_q <= {LOCK_COUNT_W{1'b0}};
      fail_count_q <= {COUNT_W{1'b0}};
      freq_lock_q <= 1'b0;
    end else if (reg_srst || clear_q) begin
      state_q <= GB_SEQ_IDLE;
      timer_q <= {TIMER_W{1'b0}};
      update_count_q <= {COUNT_W{1'b0}};
      bound_count_q <= {LOCK_COUNT_W{1'b0}};
      fail_count_q <= {COUNT_W{1'b0}};
      last_weak_q <= 1'b0;
      freq_lock_q <= 1'b0;
      search_fail_q <= 1'b0;
      if (!clear_q) begin
        clear_q <= 1'b1;
        if (hs_idle) hs_q <= HS_RAISE;
      end else begin
        case (hs_q)
          HS_RAISE: if (core_abort_ack) hs_q <= HS_FALL;
          HS_FALL: begin
            if (!core_abort_ack) begin
              hs_q <= rerun_q ? HS_RAISE : HS_IDLE;
              rerun_q <= 1'b0;
            end
          end
          default:  if (!reg_srst) clear_q <= 1'b0;
        endcase
      end
    end else begin
      case (hs_q)
        HS_RAISE: if (core_abort_ack) hs_q <= HS_FALL;
        HS_FALL: begin
          if (!core_abort_ack) begin
            hs_q <= rerun_q ? HS_RAISE : HS_IDLE;
            rerun_q <= 1'b0;
          end
        end
        default:  if (take && leave_job) hs_q <= HS_RAISE;
      endcase

      if (take) begin
        state_q <= next_state;
        timer_q <= {TIMER_W{1'b0}};
      end else if (active) begin
        timer_q <= timer_next;
      end

      if (take && (next_state == GB_SEQ_FREQ_ACQ)) begin
        update_count_q <= {COUNT_W{1'b0}};
        bound_count_q  <= {LOCK_COUNT_W{1'b0}};
      end else if (active && (state_q == GB_SEQ_FREQ_ACQ) && fqa_upd_valid) begin
        update_count_q <= update_count_next;
        bound_count_q  <= bound_count_next;
      end

      if (search_passed) fail_count_q <= {COUNT_W{1'b0}};
      else if (search_failed) begin
        if (next_state != GB_SEQ_FREQ_ACQ) fail_count_q <= {COUNT_W{1'b0}};
        else fail_count_q <= fail_count_next;
      end

      if (handoff) last_weak_q <= handoff_weak;

      if (freq_locked) freq_lock_q <= 1'b1;
      else if (take && ((next_state == GB_SEQ_FREQ_ACQ) || (next_state == GB_SEQ_IDLE)))
        freq_lock_q <= 1'b0;

      if (search_failed) search_fail_q <= 1'b1;
      else if (handoff) search_fail_q <= 1'b0;
    end
  end

  // events, slews and the Doppler set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_track_q <= 1'b0;
      evt_lock_loss_q <= 1'b0;
      evt_search_fail_q <= 1'b0;
      evt_holdoff_q <= 1'b0;
      slew_valid_q <= 1'b0;
      slew_chips_q <= {SLEW_CHIPS_W{1'b0}};
      slew_frac_q <= {SLEW_FRAC_W{1'b0}};
      dop_set_valid_q <= 1'b0;
      dop_set_word_q <= {DOP_W{1'b0}};
    end else begin
      evt_track_q <= next_evt_track & ~reg_srst;
      evt_lock_loss_q <= next_evt_lock_loss & ~reg_srst;
      evt_search_fail_q <= next_evt_search_fail & ~reg_srst;
      evt_holdoff_q <= next_evt_holdoff & ~reg_srst;
      slew_valid_q <= 1'b0;
      dop_set_valid_q <= 1'b0;
      if (!reg_srst) begin
        if (handoff) begin
          slew_valid_q <= 1'b1;
          slew_chips_q <= slew_chips;
          slew_frac_q  <= target_frac;
        end else if (active && (state_q == GB_SEQ_CODE_SEARCH) && srch_slew_valid) begin
          slew_valid_q <= 1'b1;
          slew_chips_q <= {SLEW_CHIPS_W{1'b0}};
          slew_frac_q  <= srch_slew_frac;
        end
        if (handoff_weak) begin
          dop_set_valid_q <= 1'b1;
          dop_set_word_q  <= weak_dop_word;
        end else if (centre_set) begin
          dop_set_valid_q <= 1'b1;
          dop_set_word_q  <= reg_dop_centre;
        end
      end
    end
  end

  // grants and the fraction are not needed here
  wire unused_grants = srch_grant | weak_grant | (|trk_code_frac);

  wire weak_req = active && (state_q == GB_SEQ_WEAK_SEARCH) && (timer_q >= WEAK_SETTLE);

  reg [OWN_W-1:0] owner;
  always @(*) begin
    owner = GB_DOP_OWN_NONE;
    if (active) begin
      case (state_q)
        GB_SEQ_FREQ_ACQ: owner = GB_DOP_OWN_FQA;
        GB_SEQ_WEAK_SEARCH: owner = weak_req ? GB_DOP_OWN_WEAK : GB_DOP_OWN_NONE;
        GB_SEQ_PULL_IN, GB_SEQ_TRACK: owner = GB_DOP_OWN_LOOP;
        default: owner = GB_DOP_OWN_NONE;
      endcase
    end
  end

  assign seq_state = state_q;
  assign seq_dop_owner = owner;
  assign seq_fll_req = active & (state_q == GB_SEQ_FREQ_ACQ);
  assign seq_srch_req = active & (state_q == GB_SEQ_CODE_SEARCH);
  assign seq_weak_req = weak_req;
  assign seq_half_chip = (state_q == GB_SEQ_WEAK_SEARCH);
  assign seq_abort = (hs_q == HS_RAISE);
  assign seq_chan_clear = clear_q;
  assign seq_slew_valid = slew_valid_q;
  assign seq_slew_chips = slew_chips_q;
  assign seq_slew_frac = slew_frac_q;
  assign seq_dop_set_valid = dop_set_valid_q;
  assign seq_dop_set_word = dop_set_word_q;
  assign seq_freq_lock = freq_lock_q;
  assign seq_search_fail = search_fail_q;
  assign seq_srst_ack = clear_q & hs_idle;
  assign seq_evt_track = evt_track_q;
  assign seq_evt_lock_loss = evt_lock_loss_q;
  assign seq_evt_search_fail = evt_search_fail_q;
  assign seq_evt_holdoff = evt_holdoff_q;
  assign seq_illegal = seq_bad;

endmodule
