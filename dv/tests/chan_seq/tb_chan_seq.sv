// Channel sequencer test with a testbench-driven environment
module tb_chan_seq;

  localparam int TICK_LOG2 = 4;
  localparam int WEAK_TICK_LOG2 = 6;
  localparam int WATCHDOG = 200000;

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
      .reg_fll_lock_count(reg_fll_lock_count),
      .reg_fll_update_limit(reg_fll_update_limit),
      .reg_limits(reg_limits),
      .reg_dop_centre(reg_dop_centre),
      .core_abort_ack(core_abort_ack),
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
      .seq_evt_holdoff(seq_evt_holdoff)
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
  int centre_from[7];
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
    end else if (set_seen && !(state_prev == WEAK_SEARCH && seq_state == PULL_IN)) begin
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
