// Symbol sync against the model
module tb_symsync;

  import "DPI-C" function void tb_sym_restart(
    int sf,
    int hist_log2,
    int sym_passes
  );
  import "DPI-C" function int tb_sym_chip_held(
    int value,
    int hold
  );
  import "DPI-C" function void tb_sym_hold();
  import "DPI-C" function int tb_sym_lock();
  import "DPI-C" function int tb_sym_edge();
  import "DPI-C" function int tb_sym_boundaries();
  import "DPI-C" function int tb_sym_level();
  import "DPI-C" function void tb_sym_timing(int cycles);
  import "DPI-C" function int tb_sym_chip_at(
    int value,
    int hold,
    longint cycle
  );
  import "DPI-C" function void tb_sym_advance(longint cycle);
  import "DPI-C" function int tb_sym_deciding();

  localparam int HIST_LOG2 = 4;
  localparam int CHIP_CYCLES = 26;
  localparam int WATCHDOG = 250_000_000;
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] FREQ_ACQ = 3'd1;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_srst = 1'b0;
  logic reg_commit_apply = 1'b0;
  logic [14:0] reg_sf = 15'd12;
  logic [2:0] reg_sym_passes = 3'd0;
  logic [2:0] seq_state = IDLE;
  logic loop_carr_lock = 1'b1;
  logic [10:0] reg_frame_len = 11'd1024;
  logic [3:0] reg_resync = 4'd8;
  logic fsy_lock = 1'b0;
  logic trk_desp_valid = 1'b0;
  logic [4:0] trk_desp_i = 5'd0;
  logic [4:0] trk_desp_q = 5'd0;
  wire sym_boundary;
  wire sym_valid;
  wire [2:0] sym_soft;
  wire sym_lock;
  wire sym_resync;

  gb_symsync #(
      .HIST_LOG2(HIST_LOG2)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .reg_commit_apply(reg_commit_apply),
      .reg_sf(reg_sf),
      .reg_sym_passes(reg_sym_passes),
      .seq_state(seq_state),
      .loop_carr_lock(loop_carr_lock),
      .reg_frame_len(reg_frame_len),
      .reg_resync(reg_resync),
      .fsy_lock(fsy_lock),
      .trk_desp_valid(trk_desp_valid),
      .trk_desp_i(trk_desp_i),
      .trk_desp_q(trk_desp_q),
      .sym_boundary(sym_boundary),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .sym_lock(sym_lock),
      .sym_resync(sym_resync)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int expect_soft = -1;
  int expect_boundary = 0;
  int soft_count = 0;
  int soft_right = 0;
  int data_at_edge = 0;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // symbol stream of the current case
  int stream_sf;
  int stream_edge;
  int stream_amp;
  int stream_noise;
  int stream_chip;
  int pos_origin;
  int data;
  bit sign_check;

  function automatic bit held();
    return seq_state == PULL_IN && !loop_carr_lock;
  endfunction

  // Recovery count of the testbench, two counters as the specification
  // states them, kept at chip level. The tests change the holding conditions
  // only between chips, so the value in the cycle of a soft symbol stands for
  // the whole chip.
  int rec_symbols = 0;
  int rec_periods = 0;
  int resyncs_expected = 0;
  int resyncs_seen = 0;
  bit commit_on_due = 1'b0;
  bit commit_on_pulse = 1'b0;
  int commits_on_due = 0;
  int commits_on_pulse = 0;

  always @(posedge clk) if (sym_resync) resyncs_seen++;

  function automatic int period_symbols();
    int frame_len;
    frame_len = reg_frame_len < 8 ? 8 : reg_frame_len > 1024 ? 1024 : int'(reg_frame_len);
    return 16 * frame_len + 64;
  endfunction

  function automatic void rec_clear();
    rec_symbols = 0;
    rec_periods = 0;
  endfunction

  // the chip's soft symbol, if any, with lock as it stood before the chip
  function automatic bit rec_count(bit sent, bit locked);
    if (reg_resync == 0 || seq_state != TRACK || !locked || fsy_lock) begin
      rec_clear();
      return 1'b0;
    end
    if (!sent) return 1'b0;
    if (rec_symbols >= period_symbols() - 1) begin
      rec_symbols = 0;
      if (rec_periods >= int'(reg_resync) - 1) begin
        rec_periods = 0;
        return 1'b1;
      end
      rec_periods++;
    end else begin
      rec_symbols++;
    end
    return 1'b0;
  endfunction

  // One chip: drive it, feed the model, then check the boundary, the soft
  // symbol and the recovery pulse the cycles after. A carrier lock change
  // given with the chip takes effect in the chip's own cycle. A commit asked
  // for at the recovery is placed in the cycle of the soft symbol that makes
  // the count due, or in the cycle of the pulse. Chips come every CHIP_CYCLES
  // cycles, the rate in use, so the lock is checked after the edge decision of
  // the chip's level is done.
  task automatic chip(int value, int lock_with_chip = -1);
    int count_in, out, lock_before;
    bit due, commit_valid, commit_pulse;
    @(negedge clk);
    if (lock_with_chip >= 0) loop_carr_lock = lock_with_chip[0];
    trk_desp_valid = 1'b1;
    trk_desp_i = value[4:0];
    trk_desp_q = 5'd1;
    count_in = tb_sym_boundaries();
    lock_before = tb_sym_lock();
    out = tb_sym_chip_held(value, held());
    due = rec_count(out >= 0, lock_before != 0);
    commit_valid = due && commit_on_due;
    commit_pulse = due && commit_on_pulse && !commit_valid;
    if (commit_valid) due = 1'b0;
    @(negedge clk);
    trk_desp_valid = 1'b0;
    if (sym_boundary != (tb_sym_boundaries() != count_in))
      fail($sformatf("boundary %0d, model %0d", sym_boundary, tb_sym_boundaries() != count_in));
    if (sym_resync) fail("recovery pulse in the cycle after a chip");
    @(negedge clk);
    if (sym_valid != (out >= 0)) fail($sformatf("soft valid %0d, model %0d", sym_valid, out));
    else if (sym_valid) begin
      soft_count++;
      if (sym_soft != out[2:0]) fail($sformatf("soft %0d, model %0d", sym_soft, out));
      if (!sign_check || (sym_soft >= 4) == (data_at_edge < 0)) soft_right++;
    end
    if (sym_resync) fail("recovery pulse with the soft symbol");
    reg_commit_apply = commit_valid;
    @(negedge clk);
    reg_commit_apply = commit_pulse;
    if (sym_resync != due)
      fail($sformatf("recovery pulse %0d, expected %0d (%0d symbols, %0d periods counted)", sym_resync,
                     due, rec_symbols, rec_periods));
    if (due) begin
      tb_sym_hold();
      resyncs_expected++;
    end
    if (commit_valid || commit_pulse) begin
      tb_sym_restart(stream_sf, HIST_LOG2, int'(reg_sym_passes));
      rec_clear();
      pos_origin = stream_chip + 1;
      commits_on_due += commit_valid;
      commits_on_pulse += commit_pulse;
      commit_on_due = 1'b0;
      commit_on_pulse = 1'b0;
    end
    repeat (CHIP_CYCLES - 4) @(negedge clk);
    reg_commit_apply = 1'b0;
    if (sym_lock != (tb_sym_lock() != 0))
      fail($sformatf("lock %0d, model %0d", sym_lock, tb_sym_lock()));
  endtask

  // carrier lock and state changes in the idle cycle before the next chip
  task automatic set_lock(bit lock);
    loop_carr_lock = lock;
    if (held()) tb_sym_hold();
  endtask

  task automatic set_state(logic [2:0] state);
    seq_state = state;
    if (held()) tb_sym_hold();
  endtask

  task automatic start_case(int sf, int true_edge, int amp, int noise, bit lock);
    reg_sf = sf[14:0];
    seq_state = IDLE;
    loop_carr_lock = lock;
    repeat (3) @(negedge clk);
    seq_state = PULL_IN;
    tb_sym_restart(sf, HIST_LOG2, int'(reg_sym_passes));
    if (held()) tb_sym_hold();
    stream_sf = sf;
    stream_edge = true_edge;
    stream_amp = amp;
    stream_noise = noise;
    stream_chip = 0;
    pos_origin = 0;
    data = 1;
    sign_check = 1'b1;
    soft_count = 0;
    soft_right = 0;
  endtask

  // Random data with the symbol edge at chip offset stream_edge, amplitude
  // stream_amp and even noise up to stream_noise.
  function automatic int stream_pos();
    return (stream_chip + stream_sf - stream_edge) % stream_sf;
  endfunction

  function automatic int stream_value();
    int value, pos;
    pos = stream_pos();
    if (pos == 0) data = ($urandom_range(0, 1) != 0) ? 1 : -1;
    // the symbol just ended is the one the soft symbol belongs to
    if (pos == stream_sf - 1) data_at_edge = data;
    value = data * stream_amp + 2 * $signed($urandom_range(0, stream_noise)) - stream_noise;
    if (value > 15) value = 15;
    if (value < -15) value = -15;
    return value;
  endfunction

  task automatic next_chip(int lock_with_chip = -1);
    chip(stream_value(), lock_with_chip);
    stream_chip++;
  endtask

  task automatic stream(int chips);
    for (int n = 0; n < chips && errors <= 10; n++) next_chip();
  endtask

  // chips until the symbol position of the next chip is pos
  task automatic stream_to(int pos);
    while (stream_pos() != pos && errors <= 10) next_chip();
  endtask

  // Chips until sym_lock and then the given number of symbols. Returns the
  // chips it took to lock.
  task automatic run_to_lock(int limit, int symbols, output int chips);
    int locked_symbols = 0;
    chips = 0;
    while (!sym_lock && chips < limit && errors <= 10) begin
      next_chip();
      chips++;
    end
    while (sym_lock && locked_symbols < symbols && errors <= 10) begin
      if (stream_pos() == stream_sf - 1) locked_symbols++;
      next_chip();
    end
  endtask

  task automatic check_lock(string name);
    if (!sym_lock) fail($sformatf("%s: no symbol lock", name));
    else if (tb_sym_edge() != ((stream_edge - pos_origin) % stream_sf + stream_sf) % stream_sf)
      fail($sformatf("%s: model edge %0d, true %0d from chip %0d", name, tb_sym_edge(), stream_edge,
                     pos_origin));
    if (sym_lock && soft_right != soft_count)
      fail($sformatf("%s: %0d of %0d soft symbols have the data sign", name, soft_right, soft_count));
  endtask

  // Symbols of a search without repeated levels, each level with its wait
  // for the window, the final level with the passes of reg_sym_passes.
  function automatic int search_symbols(int sf);
    int span = sf, levels = 0, w;
    while (span > 16) begin
      w = (span >> 4) + ((span & 15) != 0);
      span = 2 * w;
      levels++;
    end
    return levels * ((1 << HIST_LOG2) + 1) + (1 << (HIST_LOG2 + (reg_sym_passes > 4 ? 4 : int'(reg_sym_passes)))) + 1;
  endfunction

  // chips is the limit at the shortest final level, and grows with its passes
  task automatic run_case(int sf, int true_edge, int amp, int noise, int chips,
                          int stop_after_lock_symbols);
    int n;
    start_case(sf, true_edge, amp, noise, 1'b1);
    if (chips < (search_symbols(sf) + 4) * sf) chips = (search_symbols(sf) + 4) * sf;
    run_to_lock(chips, stop_after_lock_symbols, n);
    check_lock($sformatf("SF %0d", sf));
    $display("SF %0d edge %0d: lock after %0d chips, %0d soft symbols", sf, true_edge, n,
             soft_count);
  endtask

  // PULL_IN starts without carrier lock. Nothing is searched until the lock
  // rises, while boundaries follow the edge at 0.
  task automatic hold_case(int sf, int true_edge, int hold_chips, bit release_with_chip);
    int n;
    start_case(sf, true_edge, 5, 4, 1'b0);
    stream(hold_chips);
    if (sym_lock) fail($sformatf("SF %0d: symbol lock during the hold", sf));
    if (tb_sym_boundaries() != hold_chips / sf)
      fail($sformatf("SF %0d: %0d boundaries in %0d held chips", sf, tb_sym_boundaries(), hold_chips));
    if (release_with_chip) next_chip(1);
    else set_lock(1'b1);
    run_to_lock(sf * 400, 8, n);
    check_lock($sformatf("SF %0d after a hold", sf));
    if (n < (1 << HIST_LOG2) * sf)
      fail($sformatf("SF %0d: lock %0d chips after the carrier lock", sf, n));
    $display("SF %0d edge %0d: held %0d chips, lock %0d chips after the carrier lock", sf,
             true_edge, hold_chips, n);
  endtask

  // Carrier lock lost in PULL_IN after symbol lock, at the chip position
  // given, and found again after hold_chips.
  task automatic drop_case(int sf, int true_edge, int drop_pos, bit drop_with_chip,
                           int hold_chips);
    int n;
    start_case(sf, true_edge, 5, 4, 1'b1);
    run_to_lock(sf * 400, 4, n);
    check_lock($sformatf("SF %0d before the drop", sf));
    stream_to((drop_pos + sf - true_edge) % sf);
    sign_check = 1'b0;
    if (drop_with_chip) next_chip(0);
    else set_lock(1'b0);
    stream(hold_chips);
    if (sym_lock) fail($sformatf("SF %0d: symbol lock kept through the drop", sf));
    set_lock(1'b1);
    run_to_lock(sf * 400, 0, n);
    sign_check = 1'b1;
    soft_count = 0;
    soft_right = 0;
    run_to_lock(0, 8, n);
    check_lock($sformatf("SF %0d after the drop", sf));
    $display("SF %0d edge %0d: carrier lock lost at chip %0d, symbol lock again", sf, true_edge,
             drop_pos);
  endtask

  // Carrier lock lost in PULL_IN when the search has reached the given level
  task automatic level_drop_case(int sf, int true_edge, int level, int hold_chips);
    int n;
    start_case(sf, true_edge, 5, 4, 1'b1);
    while (tb_sym_level() < level && !sym_lock && errors <= 10) next_chip();
    set_lock(1'b0);
    stream(hold_chips);
    set_lock(1'b1);
    run_to_lock(sf * 400, 4, n);
    check_lock($sformatf("SF %0d after a drop at level %0d", sf, level));
    $display("SF %0d edge %0d: carrier lock lost at level %0d, symbol lock after %0d chips", sf,
             true_edge, level, n);
  endtask

  // No hold in TRACK. The search goes on with the carrier lock low, whether
  // PULL_IN searched before or was held.
  task automatic track_case(int sf, int true_edge, bit pull_in_lock, int pull_in_chips);
    int n;
    start_case(sf, true_edge, 5, 4, pull_in_lock);
    stream(pull_in_chips);
    set_state(TRACK);
    set_lock(1'b0);
    run_to_lock(sf * 400, 4, n);
    check_lock($sformatf("SF %0d in TRACK", sf));
    set_lock(1'b1);
    stream(sf + 3);
    set_lock(1'b0);
    stream(2 * sf);
    check_lock($sformatf("SF %0d in TRACK, lock toggled", sf));
    $display("SF %0d edge %0d: TRACK after %0d chips of PULL_IN, lock after %0d more chips", sf,
             true_edge, pull_in_chips, n);
  endtask

  // A chip every 4 cycles, the fastest the port allows, so that chips arrive
  // during every edge decision. The model runs with the decision's 20 cycles,
  // so the chips of a decision count for the position, the sum and the
  // boundaries only, and boundary, soft symbol and lock are compared with it
  // chip by chip. The search must still lock on the true edge, and from then
  // on every boundary must follow the last chip of a symbol and every soft
  // symbol have its sign. With clear 0 or 1 the first decision is cleared in
  // its third cycle by the PULL_IN hold or by a commit, and must leave no lock
  // behind.
  localparam int DECISION_CYCLES = 20;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // a signal driven at this negedge is in the cycle that ends with the next posedge
  function automatic longint this_cycle();
    return cycle + 1;
  endfunction

  task automatic fast_chip(output bit boundary, output bit deciding);
    int value, out, count_in;
    value = stream_value();
    @(negedge clk);
    trk_desp_valid = 1'b1;
    trk_desp_i = value[4:0];
    trk_desp_q = 5'd1;
    deciding = u_dut.decide_q != 0;
    count_in = tb_sym_boundaries();
    out = tb_sym_chip_at(value, held(), this_cycle());
    @(negedge clk);
    trk_desp_valid = 1'b0;
    boundary = sym_boundary;
    if (sym_boundary != (tb_sym_boundaries() != count_in))
      fail($sformatf("SF %0d, fast chips: boundary %0d, model %0d", stream_sf, sym_boundary,
                     tb_sym_boundaries() != count_in));
    @(negedge clk);
    if (sym_valid != (out >= 0)) fail($sformatf("SF %0d, fast chips: soft valid %0d, model %0d", stream_sf, sym_valid, out));
    else if (sym_valid && sym_soft != out[2:0])
      fail($sformatf("SF %0d, fast chips: soft %0d, model %0d", stream_sf, sym_soft, out));
    if (sym_valid && (sym_soft >= 4) != (data_at_edge < 0))
      fail($sformatf("SF %0d, fast chips: soft %0d for data %0d", stream_sf, sym_soft, data_at_edge));
    @(negedge clk);
    tb_sym_advance(this_cycle());
    if (sym_lock != (tb_sym_lock() != 0))
      fail($sformatf("SF %0d, fast chips: lock %0d, model %0d", stream_sf, sym_lock, tb_sym_lock()));
    stream_chip++;
  endtask

  task automatic fast_case(int sf, int true_edge, int symbols, int clear = -1);
    int chips = 0, in_decision = 0, misplaced = 0, pos, limit;
    bit boundary, deciding;
    // room for a cleared search and a whole one after it
    limit = sf * 400;
    if (limit < (2 * search_symbols(sf) + 8) * sf) limit = (2 * search_symbols(sf) + 8) * sf;
    start_case(sf, true_edge, 5, 4, 1'b1);
    tb_sym_timing(DECISION_CYCLES);
    if (clear >= 0) begin
      while (u_dut.decide_q == 0 && chips < limit && errors <= 10) begin
        fast_chip(boundary, deciding);
        chips++;
      end
      @(negedge clk);
      if (clear == 0) begin
        loop_carr_lock = 1'b0;
        tb_sym_hold();
      end else begin
        reg_commit_apply = 1'b1;
        tb_sym_restart(sf, HIST_LOG2, int'(reg_sym_passes));
      end
      @(negedge clk);
      loop_carr_lock   = 1'b1;
      reg_commit_apply = 1'b0;
      if (u_dut.decide_q != 0) fail($sformatf("SF %0d: decision kept through a clear", sf));
      repeat (20) @(negedge clk);
      if (sym_lock) fail($sformatf("SF %0d: lock from a cleared decision", sf));
    end
    while (!sym_lock && chips < limit && errors <= 10) begin
      fast_chip(boundary, deciding);
      in_decision += deciding;
      chips++;
    end
    if (!sym_lock) fail($sformatf("SF %0d, fast chips: no symbol lock after %0d chips", sf, chips));
    if (in_decision == 0) fail($sformatf("SF %0d, fast chips: no chip during a decision", sf));
    for (int n = 0; n < symbols * sf && errors <= 10; n++) begin
      pos = stream_pos();
      fast_chip(boundary, deciding);
      if (boundary != (pos == sf - 1)) misplaced++;
    end
    if (misplaced != 0) fail($sformatf("SF %0d, fast chips: %0d boundaries off the true edge", sf, misplaced));
    tb_sym_timing(0);
    $display("SF %0d edge %0d, a chip every 4 cycles%s: lock after %0d chips, %0d of them during decisions",
             sf, true_edge, clear < 0 ? "" : clear == 0 ? ", first decision held" : ", first decision committed",
             chips, in_decision);
  endtask

  // Chips 4 cycles apart, the closest the tracking channel gives them, and
  // after the last chip of every level one more chip in the very next cycle.
  // That chip meets the end of the level before the decision starts, and it
  // must stay out of the edge search as the chips of the decision do, so that
  // the next level still waits for its window. Boundary, soft symbol and lock
  // are compared with the timed model in every cycle. No channel gives a chip
  // one cycle after another, so the checker's spacing assertions are off in
  // that cycle.
  task automatic close_case(int sf, int true_edge, int symbols);
    bit exp_boundary[longint];
    int exp_soft[longint];
    int chips = 0, close_chips = 0, locked_chips = 0, idle = 0, limit, value, out, count_in;
    bit was_deciding, close_next = 1'b0, checks_off = 1'b0;
    longint now;
    limit = (search_symbols(sf) + 8) * sf;
    start_case(sf, true_edge, 5, 4, 1'b1);
    tb_sym_timing(DECISION_CYCLES);
    while (errors <= 10 && chips < limit && locked_chips < symbols * sf) begin
      @(negedge clk);
      now = this_cycle();
      if (checks_off) begin
        $asserton(0, u_dut.u_symsync_chk.a_chip_spacing);
        $asserton(0, u_dut.u_symsync_chk.a_boundary_not_with_chip);
        checks_off = 1'b0;
      end
      tb_sym_advance(now);
      if (sym_boundary != exp_boundary.exists(now))
        fail($sformatf("SF %0d, close chips: boundary %0d in cycle %0d, model %0d", sf, sym_boundary, now,
                       exp_boundary.exists(now)));
      if (sym_valid != exp_soft.exists(now))
        fail($sformatf("SF %0d, close chips: soft valid %0d in cycle %0d, model %0d", sf, sym_valid, now,
                       exp_soft.exists(now)));
      else if (sym_valid && sym_soft != exp_soft[now])
        fail($sformatf("SF %0d, close chips: soft %0d, model %0d", sf, sym_soft, exp_soft[now]));
      if (sym_lock != (tb_sym_lock() != 0))
        fail($sformatf("SF %0d, close chips: lock %0d in cycle %0d, model %0d", sf, sym_lock, now, tb_sym_lock()));
      exp_boundary.delete(now);
      exp_soft.delete(now);
      trk_desp_valid = 1'b0;
      if (idle > 0) begin
        idle--;
        continue;
      end

      // a chip in this cycle
      if (close_next) begin
        $assertoff(0, u_dut.u_symsync_chk.a_chip_spacing);
        $assertoff(0, u_dut.u_symsync_chk.a_boundary_not_with_chip);
        checks_off = 1'b1;
        close_chips++;
      end
      value = stream_value();
      trk_desp_valid = 1'b1;
      trk_desp_i = value[4:0];
      trk_desp_q = 5'd1;
      count_in = tb_sym_boundaries();
      was_deciding = tb_sym_deciding() != 0;
      out = tb_sym_chip_at(value, held(), now);
      if (tb_sym_boundaries() != count_in) exp_boundary[now+1] = 1'b1;
      if (out >= 0) exp_soft[now+2] = out;
      stream_chip++;
      chips++;
      if (sym_lock) locked_chips++;
      close_next = !was_deciding && tb_sym_deciding() != 0;
      idle = close_next ? 0 : 3;
    end
    @(negedge clk);
    trk_desp_valid = 1'b0;
    tb_sym_timing(0);
    check_lock($sformatf("SF %0d, close chips", sf));
    if (close_chips == 0) fail($sformatf("SF %0d, close chips: no chip right after a level", sf));
    $display("SF %0d edge %0d, chips every 4 cycles and one right after each level: lock after %0d chips, %0d close",
             sf, true_edge, chips - locked_chips, close_chips);
  endtask

  // Symbols sent since the last restart of the tests' own counts
  function automatic int symbols_of(int chips);
    return chips / stream_sf;
  endfunction

  // Lock on the true edge in PULL_IN, enter TRACK, then move the sent symbol
  // timing by shift chips, so the locked edge is wrong from then on. The
  // recovery must come after exactly R * P sent symbols without frame lock,
  // and the search after it must find the moved edge.
  task automatic wrong_edge_case(int sf, int true_edge, int shift, int frame_len, int resync,
                                 output int chips_to_pulse, output int chips_to_lock);
    int n, seen;
    reg_frame_len = frame_len[10:0];
    reg_resync = resync[3:0];
    start_case(sf, true_edge, 5, 4, 1'b1);
    run_to_lock(sf * 400, 2, n);
    check_lock($sformatf("SF %0d before the move", sf));
    stream_to(0);
    set_state(TRACK);
    stream_edge = (true_edge + shift + sf) % sf;
    sign_check = 1'b0;
    seen = resyncs_seen;
    chips_to_pulse = 0;
    while (resyncs_seen == seen && chips_to_pulse < sf * (resync * period_symbols() + 4) && errors <= 10) begin
      next_chip();
      chips_to_pulse++;
    end
    if (resyncs_seen == seen) fail($sformatf("SF %0d: no recovery after %0d chips", sf, chips_to_pulse));
    if (sym_lock) fail($sformatf("SF %0d: symbol lock kept through the recovery", sf));
    run_to_lock(sf * 400, 0, chips_to_lock);
    sign_check = 1'b1;
    soft_count = 0;
    soft_right = 0;
    run_to_lock(0, 8, n);
    check_lock($sformatf("SF %0d after the recovery", sf));
    $display("SF %0d edge %0d moved by %0d, L %0d, RESYNC %0d: pulse after %0d symbols, lock %0d chips later",
             sf, true_edge, shift, frame_len, resync, symbols_of(chips_to_pulse), chips_to_lock);
  endtask

  // a run of symbols with the frame lock high in the middle
  task automatic frame_lock_symbols(int free_symbols, int locked_symbols);
    stream(free_symbols * stream_sf);
    fsy_lock = 1'b1;
    stream(locked_symbols * stream_sf);
    fsy_lock = 1'b0;
  endtask

  // Every condition that holds the count, each met with a wrong edge, and the
  // pulse after a full R * P symbols once the condition is gone.
  task automatic hold_rules_case();
    int pulse, lock, seen;
    // frame lock in the middle of a run starts the count again
    wrong_edge_case(12, 3, 4, 3, 1, pulse, lock);
    stream_to(0);
    frame_lock_symbols(0, 1);
    stream_edge = (stream_edge + 5) % 12;
    sign_check = 1'b0;
    seen = resyncs_seen;
    frame_lock_symbols(150, 20);
    if (resyncs_seen != seen) fail("recovery while the count was held by frame lock");
    stream(192 * 12);
    if (resyncs_seen != seen + 1) fail("no recovery 192 symbols after frame lock fell");
    run_to_lock(12 * 400, 0, lock);
    sign_check = 1'b1;
    soft_count = 0;
    soft_right = 0;
    run_to_lock(0, 8, lock);
    check_lock("SF 12 after frame lock fell");

    // no count in PULL_IN, nor with RESYNC at 0, and a new limit written
    // without a commit counts from the next symbol on
    stream_to(0);
    stream_edge = (stream_edge + 7) % 12;
    sign_check = 1'b0;
    seen = resyncs_seen;
    set_state(PULL_IN);
    stream(300 * 12);
    set_state(TRACK);
    reg_resync = 4'd0;
    stream(300 * 12);
    if (resyncs_seen != seen) fail("recovery in PULL_IN or with RESYNC 0");
    reg_resync = 4'd1;
    stream(192 * 12);
    if (resyncs_seen != seen + 1) fail("no recovery 192 symbols after RESYNC was set");
    run_to_lock(12 * 400, 8, lock);

    // a limit lowered in the middle of a run ends it at the next period end
    reg_resync = 4'd3;
    stream_to(0);
    frame_lock_symbols(0, 1);
    stream_edge = (stream_edge + 2) % 12;
    sign_check = 1'b0;
    seen = resyncs_seen;
    stream((2 * 192 + 50) * 12);
    reg_resync = 4'd1;
    stream(141 * 12);
    if (resyncs_seen != seen) fail("a lowered limit ended the run before the period end");
    stream(12);
    if (resyncs_seen != seen + 1) fail("a lowered limit did not end the run at the period end");
    run_to_lock(12 * 400, 8, lock);
    $display("SF 12: frame lock, PULL_IN, RESYNC 0 and a lowered RESYNC hold or end the count");
  endtask

  // restarts in the cycle of the last counted symbol and of the pulse, the
  // soft reset and a loss of lock
  task automatic restart_rules_case();
    int pulse, lock, seen;
    wrong_edge_case(12, 8, -3, 0, 2, pulse, lock);

    // a commit in the cycle of the symbol that makes the count due wins
    stream_to(0);
    frame_lock_symbols(0, 1);
    stream_edge = (stream_edge + 6) % 12;
    sign_check = 1'b0;
    seen = resyncs_seen;
    commit_on_due = 1'b1;
    stream((2 * 192 + 2) * 12);
    if (commits_on_due != 1 || resyncs_seen != seen) fail("a commit with the due symbol left a pulse");
    run_to_lock(12 * 400, 8, lock);
    check_lock("SF 12 after the commit");

    // a commit in the cycle of the pulse leaves it
    stream_to(0);
    frame_lock_symbols(0, 1);
    stream_edge = (stream_edge + 6) % 12;
    sign_check = 1'b0;
    seen = resyncs_seen;
    commit_on_pulse = 1'b1;
    stream((2 * 192 + 2) * 12);
    if (commits_on_pulse != 1 || resyncs_seen != seen + 1) fail("a commit in the pulse cycle took the pulse");
    run_to_lock(12 * 400, 8, lock);

    // a soft reset and a loss of lock restart symbol sync and the count
    for (int cause = 0; cause < 2; cause++) begin
      stream_to(0);
    frame_lock_symbols(0, 1);
      stream_edge = (stream_edge + 5) % 12;
      sign_check = 1'b0;
      seen = resyncs_seen;
      stream(300 * 12);
      @(negedge clk);
      if (cause == 0) reg_srst = 1'b1;
      else seq_state = FREQ_ACQ;
      repeat (3) @(negedge clk);
      reg_srst = 1'b0;
      seq_state = PULL_IN;
      tb_sym_restart(stream_sf, HIST_LOG2, int'(reg_sym_passes));
      rec_clear();
      pos_origin = stream_chip;
      run_to_lock(12 * 400, 0, lock);
      check_lock(cause == 0 ? "SF 12 after the soft reset" : "SF 12 after the loss of lock");
      set_state(TRACK);
      stream(100 * 12);
      if (resyncs_seen != seen) fail("recovery from a count begun before the restart");
    end
    $display("SF 12: commits at the due symbol and the pulse, soft reset and loss of lock");
  endtask

  initial begin
    int true_edge;
    int sym_passes;
    // A new pass count for every run seed, unless the run names one. The
    // stimulus draws below stay on their fixed seed.
    sym_passes = $urandom_range(0, 7);
    void'($value$plusargs("sym_passes=%d", sym_passes));
    reg_sym_passes = sym_passes[2:0];
    $display("SYM_PASSES %0d: final level of %0d passes", sym_passes,
             1 << (HIST_LOG2 + (sym_passes > 4 ? 4 : sym_passes)));
    void'($urandom(7));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // every rule at the shortest symbol, with sign noise
    run_case(12, 5, 5, 6, 12 * 400, 200);

    // single refinement level
    run_case(100, 63, 5, 4, 100 * 120, 20);

    // long symbols, edge at a random chip
    true_edge = $urandom_range(0, 2045);
    run_case(2046, true_edge, 5, 4, 2046 * 90, 8);
    // SYM_PASSES 0 here, because SYM_PASSES 4 would add 240 symbols, 7.4
    // million chips or 190 million cycles, at this rate
    true_edge = $urandom_range(0, 30689);
    begin
      logic [2:0] run_passes;
      run_passes = reg_sym_passes;
      reg_sym_passes = 3'd0;
      run_case(30690, true_edge, 5, 4, 30690 * 100, 3);
      reg_sym_passes = run_passes;
    end

    // carrier lock hold in PULL_IN
    hold_case(100, 63, 100 * 45 + 37, 1'b0);
    hold_case(12, 5, 12 * 40 + 7, 1'b1);
    drop_case(100, 63, 62, 1'b1, 100 * 5 + 20);
    drop_case(100, 63, 20, 1'b0, 250);
    drop_case(12, 5, 9, 1'b0, 12 * 3 + 4);
    true_edge = $urandom_range(0, 2045);
    level_drop_case(2046, true_edge, 2, 2046 * 3 + 500);
    track_case(100, 63, 1'b1, 500);
    track_case(100, 63, 1'b0, 737);

    // chips faster than in use, into the decisions
    fast_case(12, 7, 40);
    fast_case(100, 30, 8);
    true_edge = $urandom_range(0, 2045);
    fast_case(2046, true_edge, 4);
    fast_case(12, 2, 20, 0);
    fast_case(12, 9, 20, 1);


    // recovery from a wrong edge
    begin
      int pulse, lock;
      wrong_edge_case(12, 5, 6, 8, 2, pulse, lock);
      if (pulse != 2 * 192 * 12) fail($sformatf("recovery after %0d chips, expected 4,608", pulse));
      wrong_edge_case(100, 63, 40, 20, 1, pulse, lock);
      wrong_edge_case(12, 0, -6, 1500, 1, pulse, lock);
      if (pulse != 16448 * 12) fail($sformatf("recovery after %0d chips, expected 197,376", pulse));
    end
    hold_rules_case();
    restart_rules_case();
    if (resyncs_seen != resyncs_expected)
      fail($sformatf("%0d recovery pulses, expected %0d", resyncs_seen, resyncs_expected));
    $display("%0d recovery pulses, %0d expected", resyncs_seen, resyncs_expected);

    // a chip in the cycle after a level's last chip
    close_case(12, 4, 20);
    close_case(100, 71, 8);
    true_edge = $urandom_range(0, 2045);
    close_case(2046, true_edge, 4);

    // a commit restarts symbol sync
    @(negedge clk);
    reg_commit_apply = 1'b1;
    @(negedge clk);
    reg_commit_apply = 1'b0;
    if (sym_lock) fail("commit did not restart symbol sync");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
