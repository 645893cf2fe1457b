// Channel sequencer test with a testbench-driven environment
module tb_chan_seq;

  localparam int TICK_LOG2 = 4;
  localparam int WEAK_TICK_LOG2 = 6;
  localparam int WATCHDOG = 400000;

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] FREQ_ACQ = 3'd1;
  localparam logic [2:0] CODE_SEARCH = 3'd2;
  localparam logic [2:0] WEAK_SEARCH = 3'd3;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [2:0] HOLDOFF = 3'd6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_enable = 1'b0;
  logic reg_srst = 1'b0;
  logic [1:0] reg_acq_sel = 2'd0;
  logic reg_weak_fallback = 1'b0;
  logic reg_weak_en = 1'b1;
  logic [14:0] reg_sf = 15'd2046;
  logic core_fault = 1'b0;
  logic [3:0] reg_fll_lock_count = 4'd3;
  logic [7:0] reg_fll_update_limit = 8'd5;
  logic [31:0] reg_limits;
  logic core_abort_ack = 1'b0;
  logic fqa_upd_valid = 1'b0;
  logic fqa_upd_in_bound = 1'b0;
  logic srch_grant = 1'b0;
  logic srch_slew_valid = 1'b0;
  logic [7:0] srch_slew_frac = 8'd0;
  logic srch_done = 1'b0;
  logic srch_found = 1'b0;
  logic [9:0] srch_target_chip = 10'd0;
  logic [7:0] srch_target_frac = 8'd0;
  logic weak_grant = 1'b0;
  logic weak_done = 1'b0;
  logic weak_found = 1'b0;
  logic [9:0] weak_target_chip = 10'd0;
  logic [7:0] weak_target_frac = 8'd0;
  logic [31:0] weak_dop_word = 32'd0;
  logic [31:0] reg_dop_centre = 32'hFFF0_1234;
  logic [9:0] trk_code_chip = 10'd0;
  logic [31:0] trk_code_frac = 32'd0;
  logic loop_code_lock = 1'b0;
  logic loop_carr_lock = 1'b0;
  wire [2:0] seq_state;
  wire [1:0] seq_dop_owner;
  wire seq_fll_req;
  wire seq_srch_req;
  wire seq_weak_req;
  wire seq_half_chip;
  wire seq_illegal;
  wire seq_abort;
  wire seq_chan_clear;
  wire seq_slew_valid;
  wire [10:0] seq_slew_chips;
  wire [7:0] seq_slew_frac;
  wire seq_dop_set_valid;
  wire [31:0] seq_dop_set_word;
  wire seq_freq_lock;
  wire seq_search_fail;
  wire seq_srst_ack;
  wire seq_evt_track;
  wire seq_evt_lock_loss;
  wire seq_evt_search_fail;
  wire seq_evt_holdoff;

  // limits: pull-in 3, holdoff 2, searches 2, weak 2
  localparam logic [7:0] L_PULL_IN = 8'd3;
  localparam logic [7:0] L_HOLDOFF = 8'd2;
  localparam logic [7:0] L_SEARCHES = 8'd2;
  localparam logic [7:0] L_WEAK = 8'd2;
  initial reg_limits = {L_WEAK, L_SEARCHES, L_HOLDOFF, L_PULL_IN};

  gb_chan_seq #(
      .WEAK_EN(1),
      .TICK_LOG2(TICK_LOG2),
      .WEAK_TICK_LOG2(WEAK_TICK_LOG2)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_enable(reg_enable),
      .reg_srst(reg_srst),
      .reg_acq_sel(reg_acq_sel),
      .reg_weak_fallback(reg_weak_fallback),
      .reg_weak_en(reg_weak_en),
      .reg_sf(reg_sf),
      .reg_fll_lock_count(reg_fll_lock_count),
      .reg_fll_update_limit(reg_fll_update_limit),
      .reg_limits(reg_limits),
      .reg_dop_centre(reg_dop_centre),
      .core_abort_ack(core_abort_ack),
      .core_fault(core_fault),
      .fqa_upd_valid(fqa_upd_valid),
      .fqa_upd_in_bound(fqa_upd_in_bound),
      .srch_grant(srch_grant),
      .srch_slew_valid(srch_slew_valid),
      .srch_slew_frac(srch_slew_frac),
      .srch_done(srch_done),
      .srch_found(srch_found),
      .srch_target_chip(srch_target_chip),
      .srch_target_frac(srch_target_frac),
      .weak_grant(weak_grant),
      .weak_done(weak_done),
      .weak_found(weak_found),
      .weak_target_chip(weak_target_chip),
      .weak_target_frac(weak_target_frac),
      .weak_dop_word(weak_dop_word),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .seq_state(seq_state),
      .seq_dop_owner(seq_dop_owner),
      .seq_fll_req(seq_fll_req),
      .seq_srch_req(seq_srch_req),
      .seq_weak_req(seq_weak_req),
      .seq_half_chip(seq_half_chip),
      .seq_abort(seq_abort),
      .seq_chan_clear(seq_chan_clear),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(seq_slew_chips),
      .seq_slew_frac(seq_slew_frac),
      .seq_dop_set_valid(seq_dop_set_valid),
      .seq_dop_set_word(seq_dop_set_word),
      .seq_freq_lock(seq_freq_lock),
      .seq_search_fail(seq_search_fail),
      .seq_srst_ack(seq_srst_ack),
      .seq_evt_track(seq_evt_track),
      .seq_evt_lock_loss(seq_evt_lock_loss),
      .seq_evt_search_fail(seq_evt_search_fail),
      .seq_evt_holdoff(seq_evt_holdoff),
      .seq_illegal(seq_illegal)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  int aborts = 0;
  int evt_track = 0;
  int evt_loss = 0;
  int evt_fail = 0;
  int evt_holdoff = 0;
  int ack_fall_cycle = 0;
  int ack_delay = 2;

  // abort responder with a varying delay, four-phase
  int ack_wait = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (seq_abort && !core_abort_ack) begin
      if (ack_wait >= ack_delay) begin
        core_abort_ack <= 1'b1;
        ack_wait <= 0;
        aborts <= aborts + 1;
      end else ack_wait <= ack_wait + 1;
    end else if (!seq_abort && core_abort_ack) begin
      core_abort_ack <= 1'b0;
      ack_fall_cycle <= cycle + 1;
      ack_delay <= (ack_delay % 5) + 1;
    end
  end

  // events counted as they rise, so a check right after the edge sees them
  always @(posedge seq_evt_track) evt_track++;
  always @(posedge seq_evt_lock_loss) evt_loss++;
  always @(posedge seq_evt_search_fail) evt_fail++;
  always @(posedge seq_evt_holdoff) evt_holdoff++;

  // free-running code phase of the tracking unit
  always @(posedge clk) begin
    trk_code_frac <= trk_code_frac + 32'h0997_3333;
    if (trk_code_frac + 32'h0997_3333 < trk_code_frac)
      trk_code_chip <= (trk_code_chip == 10'd1022) ? 10'd0 : trk_code_chip + 1'b1;
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s (state %0d, cycle %0d)", msg, seq_state, cycle);
  endfunction

  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_state(logic [2:0] s, int limit = 20000);
    int n = 0;
    while (seq_state != s && n < limit) begin
      step();
      n++;
    end
    if (seq_state != s) fail($sformatf("state %0d not reached", s));
  endtask

  task automatic wait_req(ref logic req_seen, input int limit = 100);
    int n = 0;
    while (!req_seen && n < limit) begin
      step();
      n++;
    end
  endtask

  task automatic fll_update(logic in_bound);
    int n = 0;
    while (!seq_fll_req && n < 100) begin
      step();
      n++;
    end
    if (!seq_fll_req) fail("no frequency request");
    fqa_upd_valid = 1'b1;
    fqa_upd_in_bound = in_bound;
    step();
    fqa_upd_valid = 1'b0;
    step(3);
  endtask

  task automatic search_done(logic found, logic [9:0] chip, logic [7:0] frac,
                             output int expect_diff);
    int n = 0;
    while (!seq_srch_req && n < 100) begin
      step();
      n++;
    end
    if (!seq_srch_req) fail("no search request");
    srch_grant = 1'b1;
    step(5);
    srch_slew_valid = 1'b1;
    srch_slew_frac  = 8'd64;
    step();
    srch_slew_valid = 1'b0;
    if (!seq_slew_valid || seq_slew_chips != 0 || seq_slew_frac != 8'd64)
      fail("pass slew not forwarded");
    step(5);
    srch_done = 1'b1;
    srch_found = found;
    srch_target_chip = chip;
    srch_target_frac = frac;
    expect_diff = handoff_slew(chip, frac);
    step();
    srch_done  = 1'b0;
    srch_grant = 1'b0;
  endtask

  // whole chips to the target, nearest way round, plus the target fraction
  function automatic int handoff_slew(logic [9:0] chip, logic [7:0] frac);
    int d = int'(chip) - int'(trk_code_chip);
    if (d > 511) d -= 1023;
    if (d < -511) d += 1023;
    return d * 256 + int'(frac);
  endfunction

  task automatic check_slew(int expect_diff);
    int got;
    got = int'($signed(seq_slew_chips)) * 256 + int'(seq_slew_frac);
    if (!seq_slew_valid) fail("handoff slew missing");
    else if (got != expect_diff)
      fail($sformatf("handoff slew %0d, expected %0d", got, expect_diff));
  endtask

  task automatic check_timed_exit(logic [2:0] from, logic [2:0] to, int ticks, int tick_log2);
    int start_cycle, expect_cycle;
    wait_state(from);
    // the limit counts from the end of the handshake
    while (seq_abort || core_abort_ack) step();
    start_cycle = (ack_fall_cycle > cycle - 1) ? ack_fall_cycle : cycle - 1;
    if (ack_fall_cycle < cycle - 1) start_cycle = cycle - 1;
    expect_cycle = start_cycle + 1 + (ticks << tick_log2);
    wait_state(to, (ticks << tick_log2) + 100);
    if (cycle - 1 != expect_cycle && cycle != expect_cycle)
      fail($sformatf(
           "%0d left after %0d cycles, expected %0d",
           from,
           cycle - start_cycle,
           expect_cycle - start_cycle
           ));
  endtask

  int d;

  // wait out a running handshake
  task automatic settle();
    int n = 0;
    step();
    while ((seq_abort || core_abort_ack) && n < 100) begin
      step();
      n++;
    end
    // the acknowledge falls at the edge the sequencer samples it
    step();
  endtask

  // soft reset, then a fresh start from IDLE into FREQ_ACQ
  task automatic restart_channel();
    reg_srst = 1'b1;
    step();
    while (!seq_srst_ack) step();
    reg_srst = 1'b0;
    wait_state(FREQ_ACQ, 10);
    settle();
  endtask

  // the state entered next, and no other
  task automatic expect_next(logic [2:0] from, logic [2:0] to, string route, int limit = 200);
    int n = 0;
    while (seq_state == from && n < limit) begin
      step();
      n++;
    end
    if (seq_state != to)
      fail($sformatf("%s at SF %0d: state %0d, expected %0d", route, reg_sf, seq_state, to));
    else $display("%s at SF %0d: state %0d", route, reg_sf, seq_state);
    if (seq_state == WEAK_SEARCH && (reg_sf < 2046 || !reg_weak_en))
      fail($sformatf("%s entered WEAK_SEARCH at SF %0d", route, reg_sf));
  endtask

  // weak search handoff, with a Doppler word written by the search first
  task automatic weak_handoff(logic found, logic [9:0] chip, logic [7:0] frac, logic [31:0] word);
    int n = 0;
    int req_delay = 0;
    if (!seq_half_chip) fail("no half-chip spacing in WEAK_SEARCH");
    while (!seq_weak_req && n < 200) begin
      step();
      n++;
    end
    if (!seq_weak_req) fail("no weak request");
    if (seq_dop_owner != 2'd3) fail("owner not WEAK while the weak request is high");
    if (!seq_half_chip) fail("no half-chip spacing while the weak request is high");
    step(9);
    weak_done = 1'b1;
    weak_found = found;
    weak_target_chip = chip;
    weak_target_frac = frac;
    weak_dop_word = word;
    d = handoff_slew(chip, frac);
    step();
    weak_done  = 1'b0;
    weak_found = 1'b0;
    if (found) begin
      check_slew(d);
      if (!seq_dop_set_valid || seq_dop_set_word != word) fail("weak Doppler word not set");
      if (seq_state != PULL_IN) fail("no PULL_IN after the weak search");
      if (seq_half_chip) fail("half-chip spacing kept in PULL_IN");
    end else begin
      if (seq_state != HOLDOFF) fail("no HOLDOFF after a failed weak search");
      if (!seq_search_fail || !seq_evt_search_fail || !seq_evt_holdoff)
        fail("failed weak search not reported");
    end
  endtask

  task automatic lock_to_track();
    settle();
    loop_code_lock = 1'b1;
    loop_carr_lock = 1'b1;
    wait_state(TRACK, 10);
    step(5);
  endtask

  task automatic drop_lock();
    loop_code_lock = 1'b0;
    step();
    loop_carr_lock = 1'b0;
  endtask

  // one cycle of an illegal value in a state register, written from here
  task automatic inject_state(logic [2:0] value);
    u_dut.state_q = value;
    #1;
    if (!seq_illegal) fail("illegal state not flagged");
    step();
    if (seq_illegal) fail("illegal flag longer than a cycle");
    if (seq_state != IDLE) fail("illegal state did not return to IDLE");
  endtask

  task automatic inject_handshake();
    u_dut.hs_q = 2'd3;
    #1;
    if (!seq_illegal) fail("illegal handshake not flagged");
    step();
    if (seq_state != IDLE) fail("illegal handshake did not return to IDLE");
  endtask

  task automatic fault_pulse();
    restart_seen = 1'b1;
    core_fault   = 1'b1;
    step();
    core_fault = 1'b0;
    if (!seq_abort && !core_abort_ack) fail("fault did not abort");
  endtask

  // Pending slew of the tracking channel. A request waits SLEW_DELAY cycles
  // before it takes effect, and the first cycle of an abort cancels it unless
  // a request comes in that cycle. The abort rises are counted as well.
  localparam int SLEW_DELAY = 352;
  int slew_left = 0;
  int slews_landed = 0;
  int abort_rises = 0;
  logic abort_prev = 1'b0;

  always @(posedge clk) begin
    abort_prev <= seq_abort;
    if (seq_abort && !abort_prev) abort_rises <= abort_rises + 1;
    if (seq_slew_valid) slew_left <= SLEW_DELAY;
    else if (seq_abort && !abort_prev) slew_left <= 0;
    else if (slew_left > 0) begin
      slew_left <= slew_left - 1;
      if (slew_left == 1) slews_landed <= slews_landed + 1;
    end
  end

  // An illegal value while the handoff's own abort runs or after it, with
  // the handoff slew still pending. Phase 0 injects while seq_abort is high
  // and the acknowledge low, 1 in the first cycle of the acknowledge, 2 in
  // FALL with the acknowledge still high and 3 after the handshake. The
  // recovery must raise seq_abort once more after the illegal value, so the
  // slew never lands, and then reacquire from FREQ_ACQ.
  task automatic illegal_with_slew(int phase, bit handshake_value);
    int rises, landed, acks, n;
    restart_channel();
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    settle();
    ack_delay = 3;
    search_done(1'b1, 10'd300 + 10'(phase * 100), 8'd0, d);
    if (!seq_abort || !seq_slew_valid) fail("handoff slew not in the first cycle of its abort");
    step();
    case (phase)
      0: if (!seq_abort || core_abort_ack) fail("abort not waiting for its acknowledge");
      1: begin
        while (!core_abort_ack) step();
        if (!seq_abort) fail("acknowledge without the abort");
      end
      2: begin
        while (!core_abort_ack) step();
        step();
        if (seq_abort || !core_abort_ack) fail("not in FALL with the acknowledge high");
      end
      default: begin
        settle();
        if (slew_left == 0) fail("handoff slew not pending after its handshake");
      end
    endcase
    rises = abort_rises;
    landed = slews_landed;
    acks = aborts;
    if (handshake_value) inject_handshake();
    else inject_state(3'd7);
    n = 0;
    while (seq_state != FREQ_ACQ && n < 200) begin
      if (seq_state != IDLE) fail("left IDLE before FREQ_ACQ");
      step();
      n++;
    end
    if (seq_state != FREQ_ACQ) fail("no reacquisition after the illegal value");
    if (abort_rises != rises + 1)
      fail($sformatf("phase %0d: %0d abort rises after the illegal value, expected 1", phase,
                     abort_rises - rises));
    if (slew_left != 0) fail($sformatf("phase %0d: the handoff slew survived the recovery", phase));
    settle();
    step(SLEW_DELAY + 10);
    if (slews_landed != landed) fail($sformatf("phase %0d: a slew landed after the recovery", phase));
    $display("illegal %s in phase %0d of the handoff abort: %0d abort rises, %0d acknowledges after it",
             handshake_value ? "handshake" : "state", phase, abort_rises - rises, aborts - acks);
  endtask

  int holdoff_seen;

  initial begin
    $display("chan_seq test, seed fixed");
    step(5);
    rst_n = 1'b1;
    step(3);
    if (seq_state != IDLE || seq_abort || seq_chan_clear) fail("reset state");

    // no signal from power-up, update limit then holdoff, twice
    reg_enable = 1'b1;
    wait_state(FREQ_ACQ, 10);
    if (seq_dop_owner != 2'd1) fail("owner not FQA in FREQ_ACQ");
    repeat (5) fll_update(1'b0);
    wait_state(HOLDOFF, 50);
    if (evt_holdoff != 1) fail("holdoff event missing");
    if (seq_dop_owner != 2'd0) fail("owner not NONE in HOLDOFF");
    check_timed_exit(HOLDOFF, FREQ_ACQ, L_HOLDOFF, TICK_LOG2);
    repeat (4) fll_update(1'b0);
    if (seq_state != FREQ_ACQ) fail("left FREQ_ACQ before the update limit");
    fll_update(1'b0);
    wait_state(HOLDOFF, 50);
    if (evt_holdoff != 2) fail("second holdoff event missing");
    wait_state(FREQ_ACQ);

    // in-bound run broken once, then lock after three in a row
    reg_fll_update_limit = 8'd0;
    fll_update(1'b1);
    fll_update(1'b1);
    fll_update(1'b0);
    fll_update(1'b1);
    fll_update(1'b1);
    if (seq_state != FREQ_ACQ) fail("locked without three in a row");
    fll_update(1'b1);
    wait_state(CODE_SEARCH, 20);
    if (!seq_freq_lock) fail("frequency lock status missing");

    // two failed searches reach the search limit
    search_done(1'b0, 10'd0, 8'd0, d);
    wait_state(FREQ_ACQ, 50);
    if (!seq_search_fail || evt_fail != 1) fail("search failure not reported");
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    search_done(1'b0, 10'd0, 8'd0, d);
    wait_state(HOLDOFF, 50);
    if (evt_fail != 2 || evt_holdoff != 3) fail("search limit did not reach HOLDOFF");
    wait_state(FREQ_ACQ);

    // successful search, handoff slew across the code wrap
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    search_done(1'b1, 10'd1020, 8'd200, d);
    check_slew(d);
    if (seq_state != PULL_IN) fail("no PULL_IN after the search");
    if (seq_search_fail) fail("search fail status not cleared by success");
    while (seq_abort || core_abort_ack) step();
    step();
    if (seq_dop_owner != 2'd2) fail("owner not LOOP in PULL_IN");

    // pull-in times out without lock
    check_timed_exit(PULL_IN, FREQ_ACQ, L_PULL_IN, TICK_LOG2);
    if (evt_loss != 1) fail("pull-in timeout not reported");

    // lock, track, then loss of carrier lock returns to FREQ_ACQ
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    search_done(1'b1, 10'd5, 8'd0, d);
    check_slew(d);
    while (seq_abort || core_abort_ack) step();
    step(10);
    loop_code_lock = 1'b1;
    loop_carr_lock = 1'b1;
    step();
    wait_state(TRACK, 5);
    if (evt_track != 1) fail("track event missing");
    if (seq_abort) fail("abort between PULL_IN and TRACK");
    step(20);
    loop_carr_lock = 1'b0;
    wait_state(FREQ_ACQ, 5);
    if (evt_loss != 2) fail("lock loss event missing");
    loop_code_lock = 1'b0;

    // weak fallback with no weak result times out into HOLDOFF
    reg_weak_fallback = 1'b1;
    reg_fll_update_limit = 8'd5;
    repeat (5) fll_update(1'b0);
    wait_state(WEAK_SEARCH, 50);
    if (!seq_abort) step();
    check_timed_exit(WEAK_SEARCH, HOLDOFF, L_WEAK, WEAK_TICK_LOG2);
    if (evt_holdoff != 4) fail("weak timeout did not raise holdoff");
    wait_state(FREQ_ACQ);

    // weak search finds the signal, then a loss of lock returns to it
    repeat (5) fll_update(1'b0);
    wait_state(WEAK_SEARCH, 50);
    while (!seq_weak_req) step();
    step(7);
    weak_done = 1'b1;
    weak_found = 1'b1;
    weak_target_chip = 10'd300;
    weak_target_frac = 8'd17;
    weak_dop_word = 32'hFFF0_1234;
    d = handoff_slew(10'd300, 8'd17);
    step();
    weak_done = 1'b0;
    check_slew(d);
    if (!seq_dop_set_valid || seq_dop_set_word != 32'hFFF0_1234) fail("weak Doppler word not set");
    wait_state(PULL_IN, 5);
    while (seq_abort || core_abort_ack) step();
    loop_code_lock = 1'b1;
    loop_carr_lock = 1'b1;
    wait_state(TRACK, 10);
    step(5);
    loop_code_lock = 1'b0;
    wait_state(WEAK_SEARCH, 5);
    loop_carr_lock = 1'b0;

    // soft reset in WEAK_SEARCH, held for a while, then re-enable
    while (seq_abort || core_abort_ack) step();
    step(3);
    reg_srst = 1'b1;
    step();
    if (!seq_chan_clear || seq_state != IDLE) fail("soft reset did not clear");
    if (!seq_abort) fail("soft reset did not abort");
    while (!seq_srst_ack) step();
    step(20);
    if (!seq_srst_ack || !seq_chan_clear) fail("clear not held");
    reg_srst = 1'b0;
    step();
    if (seq_chan_clear || seq_srst_ack) fail("clear not released");
    wait_state(FREQ_ACQ, 5);
    if (seq_freq_lock || seq_search_fail) fail("status survived the soft reset");

    // soft reset released before the acknowledge arrives
    ack_delay = 5;
    reg_srst  = 1'b1;
    step();
    reg_srst = 1'b0;
    step();
    if (!seq_chan_clear) fail("clear released before the handshake");
    while (seq_chan_clear) step();
    if (core_abort_ack || seq_abort) fail("clear released during the handshake");
    wait_state(FREQ_ACQ, 5);

    // disable from FREQ_ACQ aborts to IDLE
    reg_enable = 1'b0;
    wait_state(IDLE, 5);
    if (!seq_abort) step();
    while (seq_abort || core_abort_ack) step();
    step(5);
    if (seq_state != IDLE || seq_fll_req) fail("disable did not stay in IDLE");


    // every route into WEAK_SEARCH, below and at SF 2,046
    foreach (sf_case[i]) begin
      reg_sf = sf_case[i];
      weak_open = (reg_sf >= 2046);
      reg_fll_update_limit = 8'd5;
      reg_enable = 1'b1;

      // select WEAK, frequency lock
      reg_acq_sel = 2'd2;
      reg_weak_fallback = 1'b0;
      restart_channel();
      repeat (2) fll_update(1'b1);
      fqa_upd_valid = 1'b1;
      fqa_upd_in_bound = 1'b1;
      step();
      fqa_upd_valid = 1'b0;
      expect_next(FREQ_ACQ, weak_open ? WEAK_SEARCH : CODE_SEARCH, "select WEAK after lock");

      // select WEAK, loss of lock in TRACK after a weak acquisition
      reg_sf = 15'd2046;
      restart_channel();
      repeat (3) fll_update(1'b1);
      wait_state(WEAK_SEARCH, 50);
      weak_handoff(1'b1, 10'd700, 8'd128, 32'h0123_4567);
      lock_to_track();
      reg_sf = sf_case[i];
      drop_lock();
      expect_next(TRACK, weak_open ? WEAK_SEARCH : FREQ_ACQ, "select WEAK after loss of lock");
      if (weak_open) begin
        weak_handoff(1'b0, 10'd0, 8'd0, 32'd0);
        check_timed_exit(HOLDOFF, WEAK_SEARCH, L_HOLDOFF, TICK_LOG2);
      end

      // select WEAK, HOLDOFF after the update limit
      restart_channel();
      repeat (4) fll_update(1'b0);
      fqa_upd_valid = 1'b1;
      fqa_upd_in_bound = 1'b0;
      step();
      fqa_upd_valid = 1'b0;
      expect_next(FREQ_ACQ, HOLDOFF, "update limit without fallback");
      expect_next(HOLDOFF, weak_open ? WEAK_SEARCH : FREQ_ACQ, "select WEAK after HOLDOFF", 2000);

      // fallback after the update limit
      reg_acq_sel = 2'd1;
      reg_weak_fallback = 1'b1;
      restart_channel();
      repeat (4) fll_update(1'b0);
      fqa_upd_valid = 1'b1;
      fqa_upd_in_bound = 1'b0;
      step();
      fqa_upd_valid = 1'b0;
      expect_next(FREQ_ACQ, weak_open ? WEAK_SEARCH : HOLDOFF, "fallback after the update limit");

      // fallback after a failed N-segment search
      restart_channel();
      repeat (3) fll_update(1'b1);
      wait_state(CODE_SEARCH, 50);
      search_done(1'b0, 10'd0, 8'd0, d);
      if (!seq_search_fail) fail("search failure before the fallback not reported");
      expect_next(CODE_SEARCH, weak_open ? WEAK_SEARCH : FREQ_ACQ,
                  "fallback after a failed search");

      // LAST after a weak acquisition, loss of lock in TRACK and pull-in timeout
      reg_acq_sel = 2'd0;
      reg_sf = 15'd2046;
      restart_channel();
      repeat (5) fll_update(1'b0);
      wait_state(WEAK_SEARCH, 50);
      weak_handoff(1'b1, 10'd3, 8'd0, 32'hFFFF_0001);
      lock_to_track();
      reg_sf = sf_case[i];
      drop_lock();
      expect_next(TRACK, weak_open ? WEAK_SEARCH : FREQ_ACQ, "LAST after loss of lock");
      reg_sf = 15'd2046;
      settle();
      if (seq_state == FREQ_ACQ) begin
        repeat (5) fll_update(1'b0);
        wait_state(WEAK_SEARCH, 50);
      end
      weak_handoff(1'b1, 10'd1000, 8'd1, 32'hFFFF_0002);
      reg_sf = sf_case[i];
      check_timed_exit(PULL_IN, weak_open ? WEAK_SEARCH : FREQ_ACQ, L_PULL_IN, TICK_LOG2);
      if (seq_state != (weak_open ? WEAK_SEARCH : FREQ_ACQ)) fail("LAST after pull-in timeout");
      else $display("LAST after pull-in timeout at SF %0d: state %0d", reg_sf, seq_state);
    end

    // a build without the weak search never enters it
    reg_sf = 15'd30690;
    reg_weak_en = 1'b0;
    reg_acq_sel = 2'd2;
    reg_weak_fallback = 1'b1;
    restart_channel();
    repeat (3) fll_update(1'b1);
    expect_next(FREQ_ACQ, CODE_SEARCH, "select WEAK without the weak search");
    reg_weak_en = 1'b1;
    reg_weak_fallback = 1'b0;
    reg_acq_sel = 2'd0;

    // a job lost by a shared unit restarts the channel in every job state
    restart_channel();
    fault_pulse();
    settle();
    if (seq_state != FREQ_ACQ) fail("fault in FREQ_ACQ did not restart it");
    if (seq_dop_set_valid) step();
    settle();
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    settle();
    fault_pulse();
    if (seq_state != FREQ_ACQ) fail("fault in CODE_SEARCH did not restart");
    settle();
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    search_done(1'b1, 10'd77, 8'd0, d);
    settle();
    d = evt_loss;
    fault_pulse();
    if (seq_state != FREQ_ACQ || evt_loss != d + 1) fail("fault in PULL_IN did not restart");
    settle();
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    search_done(1'b1, 10'd77, 8'd0, d);
    lock_to_track();
    fault_pulse();
    if (seq_state != FREQ_ACQ) fail("fault in TRACK did not restart");
    settle();
    reg_acq_sel = 2'd2;
    repeat (3) fll_update(1'b1);
    wait_state(WEAK_SEARCH, 50);
    settle();
    fault_pulse();
    if (seq_state != WEAK_SEARCH) fail("fault in WEAK_SEARCH did not restart it");
    settle();
    weak_handoff(1'b1, 10'd9, 8'd0, 32'd5);
    reg_acq_sel  = 2'd1;

    // illegal values in the state and handshake registers
    illegal_seen = 0;
    restart_channel();
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    settle();
    d = aborts;
    inject_state(3'd7);
    settle();
    if (aborts != d + 1) fail("illegal state did not run the abort");
    wait_state(FREQ_ACQ, 20);
    settle();
    repeat (3) fll_update(1'b1);
    wait_state(CODE_SEARCH, 50);
    search_done(1'b1, 10'd500, 8'd0, d);
    lock_to_track();
    inject_handshake();
    settle();
    wait_state(FREQ_ACQ, 20);
    settle();
    if (illegal_seen != 2) fail($sformatf("%0d illegal pulses, expected 2", illegal_seen));
    for (int phase = 0; phase < 4; phase++) illegal_with_slew(phase, 1'b0);
    // An illegal handshake value in the raise phase drops seq_abort before
    // its acknowledge, which the checker flags, so it is written only where
    // the abort is already low.
    illegal_with_slew(2, 1'b1);
    illegal_with_slew(3, 1'b1);
    if (illegal_seen != 8) fail($sformatf("%0d illegal pulses, expected 8", illegal_seen));
    restart_seen = 1'b0;

    if (aborts < 10) fail($sformatf("only %0d abort handshakes", aborts));
    foreach (centre_from[from]) begin
      if (from inside {IDLE, FREQ_ACQ, CODE_SEARCH, PULL_IN, TRACK, HOLDOFF} && centre_from[from] == 0)
        $display("note: no acquisition entry from state %0d", from);
    end
    if (centre_from[IDLE] == 0 || centre_from[HOLDOFF] == 0 || centre_from[CODE_SEARCH] == 0)
      fail("centre set not seen from IDLE, HOLDOFF and a failed search");
    if (centre_from[PULL_IN] == 0) fail("centre set not seen after a pull-in timeout");
    if (centre_from[TRACK] != 0) fail("centre set after a loss of lock in TRACK");
    if (resume_from_track == 0) fail("no loss of lock in TRACK resumed from the held word");
    if (centre_from[FREQ_ACQ] == 0) fail("centre set not seen on entry into WEAK_SEARCH");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  // centre set on every acquisition entry, with a new centre after each one
  int centre_from[8];
  logic [14:0] sf_case[2] = '{15'd2045, 15'd2046};
  logic weak_open;
  logic restart_seen = 1'b0;
  int illegal_seen = 0;
  always @(posedge clk) if (seq_illegal) illegal_seen++;
  int resume_from_track;
  logic [2:0] state_prev;
  logic [31:0] centre_prev;
  logic srst_prev;
  logic set_seen;

  always @(posedge clk) begin
    set_seen = seq_dop_set_valid;
    if (rst_n && seq_state != state_prev && !srst_prev && state_prev == TRACK) begin
      if (set_seen) fail($sformatf("Doppler set on the way out of TRACK, -> %0d", seq_state));
      resume_from_track++;
    end else if (rst_n && seq_state != state_prev && !srst_prev && (seq_state == FREQ_ACQ || seq_state == WEAK_SEARCH)) begin
      if (!set_seen || seq_dop_set_word != centre_prev)
        fail($sformatf("entry %0d -> %0d without the centre set", state_prev, seq_state));
      centre_from[state_prev]++;
      reg_dop_centre <= $urandom();
    end else if (set_seen && !(state_prev == WEAK_SEARCH && seq_state == PULL_IN) && !restart_seen) begin
      fail($sformatf("Doppler set outside an acquisition entry, %0d -> %0d", state_prev, seq_state
           ));
    end
    state_prev  <= seq_state;
    centre_prev <= reg_dop_centre;
    srst_prev   <= reg_srst;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
