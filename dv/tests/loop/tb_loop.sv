// Loop processor against the model, both channels dumping at the worst rate
module tb_loop;

  import "DPI-C" function void tb_loop_start(
    int ch,
    int loop0,
    int loop1,
    int loop2,
    int sf,
    int dump_len,
    int doppler_word
  );
  import "DPI-C" function int tb_loop_dump(
    int ch,
    int tracking,
    int half,
    int ei,
    int eq,
    int pi,
    int pq,
    int li,
    int lq
  );
  import "DPI-C" function int tb_loop_word(int ch);
  import "DPI-C" function int tb_loop_offset(int ch);
  import "DPI-C" function int tb_loop_code_lock(int ch);
  import "DPI-C" function int tb_loop_carr_lock(int ch);
  import "DPI-C" function int tb_loop_aid(
    int loop2,
    int doppler_word
  );
  import "DPI-C" function int tb_loop_power_bits(int ch);
  import "DPI-C" function void tb_loop_set_loop2(
    int ch,
    int loop2
  );

  localparam int NCH = 2;
  localparam int WATCHDOG = 3_000_000;
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] FREQ_ACQ = 3'd1;
  localparam logic [2:0] CODE_SEARCH = 3'd2;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [31:0] LOOP0_RST = 32'h3000_0240;
  localparam logic [31:0] LOOP1_RST = 32'h0844_0880;
  localparam logic [31:0] LOOP2_RST = 32'h3FB8_5B6C;
  localparam logic [31:0] FLL_GAIN_ON = 32'h0064_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NCH*32-1:0] reg_loop0;
  logic [NCH*32-1:0] reg_loop1;
  logic [NCH*32-1:0] reg_loop2;
  logic [NCH*3-1:0] seq_state;
  logic [NCH-1:0] seq_abort;
  logic [NCH*15-1:0] reg_sf;
  logic [NCH*10-1:0] reg_dump_len;
  logic [NCH*32-1:0] ddc_doppler_fcw;
  logic [NCH-1:0] trk_dump_valid;
  logic [NCH-1:0] trk_dump_half;
  logic [NCH*24-1:0] trk_early_i;
  logic [NCH*24-1:0] trk_early_q;
  logic [NCH*24-1:0] trk_prompt_i;
  logic [NCH*24-1:0] trk_prompt_q;
  logic [NCH*24-1:0] trk_late_i;
  logic [NCH*24-1:0] trk_late_q;
  wire [NCH-1:0] loop_dop_wr_valid;
  wire [NCH*32-1:0] loop_dop_word;
  wire [NCH-1:0] loop_code_valid;
  wire [NCH*32-1:0] loop_code_offset;
  wire [NCH-1:0] loop_code_lock;
  wire [NCH-1:0] loop_carr_lock;
  wire [NCH-1:0] loop_abort_ack;
  wire loop_illegal;
  wire [NCH-1:0] loop_fault;

  gb_loop #(
      .NCH(NCH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_loop0(reg_loop0),
      .reg_loop1(reg_loop1),
      .reg_loop2(reg_loop2),
      .seq_state(seq_state),
      .seq_abort(seq_abort),
      .reg_sf(reg_sf),
      .reg_dump_len(reg_dump_len),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .trk_dump_valid(trk_dump_valid),
      .trk_dump_half(trk_dump_half),
      .trk_early_i(trk_early_i),
      .trk_early_q(trk_early_q),
      .trk_prompt_i(trk_prompt_i),
      .trk_prompt_q(trk_prompt_q),
      .trk_late_i(trk_late_i),
      .trk_late_q(trk_late_q),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .loop_abort_ack(loop_abort_ack),
      .loop_illegal(loop_illegal),
      .loop_fault(loop_fault)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int pending[NCH];
  int updates[NCH];
  int aids[NCH];
  int expect_aid[NCH];
  int dump_cycle[NCH];

  // Results of the model at each interval end, in order. A dump can arrive
  // before the result of the one before it is written, so each result is
  // kept until the design writes its own.
  int exp_word[NCH][$];
  int exp_offset[NCH][$];
  int exp_code_lock[NCH][$];
  int exp_carr_lock[NCH][$];
  int exp_cycle[NCH][$];
  int latency_max = 0;
  int pair_latency_max = 0;
  bit in_pairs = 1'b0;
  logic checking = 1'b1;
  int power_avg_cases[3] = '{0, 3, 7};
  int abort_avg_cases[2] = '{3, 7};
  int half_gaps[3] = '{14, 15, 27};

  // SF and DUMP_LEN pairs: 12-chip dumps (v = 6), 1,023-chip dumps (u = v = 0),
  // SF 2,046 (u = 1), SF 30,690 (u = 5), 11 and 15-chip dumps at high SF
  // (v = 6), and a DUMP_LEN above the SF (L = SF = 100, v = 3)
  int fll_sf[7] = '{12, 2046, 2046, 30690, 2046, 30690, 100};
  int fll_dump_len[7] = '{0, 1023, 0, 0, 11, 15, 500};

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("%s (cycle %0d)", msg, cycle);
  endtask

  // Upsets are written into the step register between two clock edges, so
  // the illegal value holds for one cycle. Outside those cycles the check
  // must stay quiet.
  logic upset_window = 1'b0;
  int   illegal_seen = 0;

  always @(posedge clk) begin
    if (rst_n && loop_illegal) begin
      illegal_seen <= illegal_seen + 1;
      if (!upset_window) fail("illegal engine state with no upset");
    end
  end

  // flip one step bit of the running job once it reaches the given step,
  // and return the channel of the job
  task automatic upset_step(string name, logic aid, logic at_end, logic [4:0] step, int bit_index,
                            output int chan);
    while (!(u_dut.busy_q && u_dut.job_aid_q == aid && (aid || u_dut.job_end_q == at_end) &&
             u_dut.step_q == step))
      @(negedge clk);
    chan = u_dut.job_ch_q;
    upset_window = 1'b1;
    u_dut.step_q[bit_index] = ~u_dut.step_q[bit_index];
    #1;
    if (loop_illegal !== 1'b1 || loop_fault !== (2'b01 << chan))
      fail($sformatf(
           "%s: illegal %b fault %b for a job of channel %0d", name, loop_illegal, loop_fault, chan
           ));
    @(negedge clk);
    if (u_dut.busy_q) fail($sformatf("%s: engine still busy after the check", name));
    upset_window = 1'b0;
  endtask

  // no result of the channel is owed any more
  function automatic void forget(int c);
    pending[c] = 0;
    exp_word[c].delete();
    exp_offset[c].delete();
    exp_code_lock[c].delete();
    exp_carr_lock[c].delete();
    exp_cycle[c].delete();
  endfunction

  // the channel's sequencer aborts and starts again
  task automatic reacquire(int c);
    seq_abort[c] = 1'b1;
    forget(c);
    repeat (2) @(negedge clk);
    seq_state[c*3+:3] = FREQ_ACQ;
    seq_abort[c] = 1'b0;
    repeat (4) @(negedge clk);
    expect_aid[c] = tb_loop_aid(reg_loop2[c*32+:32], ddc_doppler_fcw[c*32+:32]);
    repeat (20) @(negedge clk);
    activate(c, PULL_IN);
    repeat (3) @(negedge clk);
  endtask

  // outputs against the model, in order per channel
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NCH; c++) begin
      if (loop_dop_wr_valid[c]) begin
        if (pending[c] == 0) fail($sformatf("ch%0d update without a pending interval", c));
        else begin
          automatic int want_word = exp_word[c].pop_front();
          automatic int want_offset = exp_offset[c].pop_front();
          automatic int want_code_lock = exp_code_lock[c].pop_front();
          automatic int want_carr_lock = exp_carr_lock[c].pop_front();
          automatic int from_cycle = exp_cycle[c].pop_front();
          pending[c]--;
          updates[c]++;
          if ($signed(loop_dop_word[c*32+:32]) != want_word)
            fail($sformatf(
                 "ch%0d Doppler word %0d, model %0d",
                 c,
                 $signed(
                     loop_dop_word[c*32+:32]
                 ),
                 want_word
                 ));
          if ($signed(loop_code_offset[c*32+:32]) != want_offset)
            fail($sformatf(
                 "ch%0d code offset %0d, model %0d",
                 c,
                 $signed(
                     loop_code_offset[c*32+:32]
                 ),
                 want_offset
                 ));
          if (loop_code_lock[c] != want_code_lock || loop_carr_lock[c] != want_carr_lock)
            fail($sformatf(
                 "ch%0d locks %0d%0d, model %0d%0d",
                 c,
                 loop_code_lock[c],
                 loop_carr_lock[c],
                 want_code_lock,
                 want_carr_lock
                 ));
          if (in_pairs && cycle - from_cycle > pair_latency_max) pair_latency_max = cycle - from_cycle;
          if (!in_pairs && cycle - from_cycle > latency_max) latency_max = cycle - from_cycle;
          if (!loop_code_valid[c]) fail("code offset not written with the Doppler word");
        end
      end else if (loop_code_valid[c]) begin
        aids[c]++;
        if ($signed(loop_code_offset[c*32+:32]) != expect_aid[c])
          fail($sformatf(
               "ch%0d aided offset %0d, expected %0d",
               c,
               $signed(
                   loop_code_offset[c*32+:32]
               ),
               expect_aid[c]
               ));
      end
    end
  end

  function automatic int rnd(int lo, int hi);
    return $urandom_range(0, hi - lo) + lo;
  endfunction

  // random loop registers of one channel
  task automatic random_regs(int c, int dumps_log2);
    logic [31:0] l0, l1, l2;
    l0 = {
      1'($urandom_range(0, 1)),
      3'(dumps_log2),
      4'($urandom_range(0, 6)),
      12'($urandom),
      12'($urandom)
    };
    l1 = {3'($urandom), 5'($urandom_range(6, 22)), 12'($urandom), 12'($urandom)};
    l2 = {
      4'($urandom_range(0, 3)), 4'($urandom_range(0, 3)), 4'($urandom), 4'($urandom), 16'($urandom)
    };
    reg_loop0[c*32+:32] = l0;
    reg_loop1[c*32+:32] = l1;
    reg_loop2[c*32+:32] = l2;
    case ($urandom_range(0, 4))
      0: reg_sf[c*15+:15] = 15'd12;
      1: reg_sf[c*15+:15] = 15'd2046;
      2: reg_sf[c*15+:15] = 15'd30690;
      default: reg_sf[c*15+:15] = 15'($urandom_range(12, 30690));
    endcase
    reg_dump_len[c*10+:10] = $urandom_range(0, 1) ? 10'd0 : 10'($urandom);
  endtask

  task automatic activate(int c, logic [2:0] state);
    seq_state[c*3+:3] = state;
    tb_loop_start(c, reg_loop0[c*32+:32], reg_loop1[c*32+:32], reg_loop2[c*32+:32], int'(reg_sf[c*15+:15]),
                  int'(reg_dump_len[c*10+:10]), ddc_doppler_fcw[c*32+:32]);
    forget(c);
  endtask

  // bit length of the model's scaling power at each interval end
  int power_bits[NCH][$];

  task automatic drive_dump(int c, int v[6], bit half = 0);
    trk_early_i[c*24+:24] = v[0][23:0];
    trk_early_q[c*24+:24] = v[1][23:0];
    trk_prompt_i[c*24+:24] = v[2][23:0];
    trk_prompt_q[c*24+:24] = v[3][23:0];
    trk_late_i[c*24+:24] = v[4][23:0];
    trk_late_q[c*24+:24] = v[5][23:0];
    trk_dump_valid[c] = 1'b1;
    trk_dump_half[c] = half;
  endtask

  // one dump of channel c, driven for one cycle and given to the model
  task automatic dump_values(int c, int v[6], bit half = 0);
    drive_dump(c, v, half);
    dump_cycle[c] = cycle;
    if (!(seq_state[c*3+:3] inside {PULL_IN, TRACK}) || seq_abort[c]) return;
    if (tb_loop_dump(c, seq_state[c*3+:3] == TRACK, trk_dump_half[c], v[0], v[1], v[2], v[3], v[4], v[5]) != 0)
    begin
      pending[c]++;
      exp_word[c].push_back(tb_loop_word(c));
      exp_offset[c].push_back(tb_loop_offset(c));
      exp_code_lock[c].push_back(tb_loop_code_lock(c));
      exp_carr_lock[c].push_back(tb_loop_carr_lock(c));
      exp_cycle[c].push_back(cycle);
      power_bits[c].push_back(tb_loop_power_bits(c));
    end
  endtask

  task automatic dump(int c, int amp, bit half = 0);
    int v[6];
    for (int k = 0; k < 6; k++) v[k] = rnd(-amp, amp);
    dump_values(c, v, half);
  endtask

  // Dumps of channel 0 only, from a carrier that turns by 0.05 rad per dump
  // with the code a little early. The prompt amplitude drops to dip_amp in
  // interval dip, and the prompt is exactly zero in interval zero. With split
  // set, a half dump 50 cycles ahead of each dump holds the early and late
  // sums of its first half, with the code error larger than in the second.
  task automatic carrier_dumps(int intervals, int amp, int dip, int dip_amp, int zero = -1, bit split = 0);
    int per = 1 << reg_loop0[30:28];
    real phase = 0.2;
    for (int k = 0; k < intervals; k++) begin
      for (int j = 0; j < per; j++) begin
        int v[6];
        real a = (k == dip) ? real'(dip_amp) : real'(amp);
        int noise = amp / 16;
        if (split) begin
          v[0] = int'(0.35 * a * $cos(phase)) + rnd(-noise, noise);
          v[1] = int'(0.35 * a * $sin(phase)) + rnd(-noise, noise);
          v[2] = int'(0.5 * a * $cos(phase)) + rnd(-noise, noise);
          v[3] = int'(0.5 * a * $sin(phase)) + rnd(-noise, noise);
          v[4] = int'(0.15 * a * $cos(phase)) + rnd(-noise, noise);
          v[5] = int'(0.15 * a * $sin(phase)) + rnd(-noise, noise);
          @(negedge clk);
          dump_values(0, v, 1);
          @(negedge clk);
          {trk_dump_valid, trk_dump_half} = '0;
          repeat (48) @(negedge clk);
          a = a / 2.0;
        end
        v[0] = int'(0.6 * a * $cos(phase)) + rnd(-noise, noise);
        v[1] = int'(0.6 * a * $sin(phase)) + rnd(-noise, noise);
        v[2] = int'(a * $cos(phase)) + rnd(-noise, noise);
        v[3] = int'(a * $sin(phase)) + rnd(-noise, noise);
        v[4] = int'(0.4 * a * $cos(phase)) + rnd(-noise, noise);
        v[5] = int'(0.4 * a * $sin(phase)) + rnd(-noise, noise);
        if (k == zero) begin
          v[2] = 0;
          v[3] = 0;
        end
        @(negedge clk);
        dump_values(0, v);
        @(negedge clk);
        {trk_dump_valid, trk_dump_half} = '0;
        repeat (98) @(negedge clk);
        phase += 0.05;
      end
    end
    repeat (60) @(negedge clk);
  endtask

  // Full-scale dump of channel 0 as the first one after activation. It is
  // built to flip the code and carrier tests of the first interval given.
  task automatic stale_dump(logic code_pass, logic carr_pass, bit half = 0);
    int v[6];
    int full = (1 << 23) - 1;
    int side = code_pass ? full : 0;
    v[0] = side;
    v[1] = 0;
    v[2] = carr_pass ? 0 : full;
    v[3] = carr_pass ? full : 0;
    v[4] = side;
    v[5] = 0;
    dump_values(0, v, half);
    @(negedge clk);
    {trk_dump_valid, trk_dump_half} = '0;
    repeat (60) @(negedge clk);
  endtask

  // Channel 0 takes the dumps of a string, with a code error worked out by
  // hand at each interval end: H and W are a half dump and a dump of fixed
  // sums, h and w full-scale dumps that must be discarded, and A an abort
  // and a new activation. The prompt has no Q part and the Doppler word is
  // 0, so the offset is g_DLL(e_code) >>> 7 with no carrier or aiding term.
  task automatic split_by_hand(int dumps_log2, string dumps);
    int full = (1 << 23) - 1;
    int half_sums[6] = '{2500, 0, 1234, -777, 1000, 0};
    int whole_sums[6] = '{2000, 0, 4000, 0, 1500, 0};
    int stale_half[6];
    int stale_whole[6];
    longint se, sl, sp;
    bit marked;
    int used, bits, shift, want;
    longint e_code;
    stale_half = '{full, 0, full, full, 0, 0};
    stale_whole = '{0, full, full, 0, 0, 0};
    reg_loop0[31:0] = 32'h0000_0240 | (32'(dumps_log2) << 28);
    reg_loop1[31:0] = LOOP1_RST;
    reg_loop2[31:0] = LOOP2_RST & ~32'h0F00_0000;
    ddc_doppler_fcw[31:0] = '0;
    seq_state[2:0] = IDLE;
    @(negedge clk);
    activate(0, PULL_IN);
    repeat (3) @(negedge clk);
    se = 0;
    sl = 0;
    sp = 0;
    marked = 0;
    used = 0;
    for (int k = 0; k < dumps.len(); k++) begin
      int ends = power_bits[0].size();
      case (dumps[k])
        "H": begin
          dump_values(0, half_sums, 1);
          se += 2500 * 2500;
          sl += 1000 * 1000;
          marked = 1;
        end
        "W": begin
          dump_values(0, whole_sums);
          se += 2000 * 2000;
          sl += 1500 * 1500;
          sp += 4000 * 4000;
          used++;
        end
        "h": dump_values(0, stale_half, 1);
        "w": dump_values(0, stale_whole);
        "A": begin
          reacquire(0);
          se = 0;
          sl = 0;
          sp = 0;
          marked = 0;
          used = 0;
        end
        default: continue;
      endcase
      if (dumps[k] != "A") begin
        @(negedge clk);
        {trk_dump_valid, trk_dump_half} = '0;
        repeat (60) @(negedge clk);
      end

      // interval end
      if (dumps[k] == "W" && used == (1 << dumps_log2)) begin
        bits = $clog2(sp + 1);
        shift = bits + 8 - (marked ? 23 : 22);
        e_code = (se - sl) >>> (shift > 0 ? shift : 0);
        if (e_code > 32767) e_code = 32767;
        want = int'(e_code) * 2;
        if (power_bits[0].size() != ends + 1)
          fail($sformatf("%s at %0d: the model ended no interval", dumps, k));
        else if (tb_loop_offset(0) != want)
          fail($sformatf("%s at %0d: model offset %0d, %0d by hand", dumps, k, tb_loop_offset(0), want));
        if (pending[0] != 0) fail($sformatf("%s at %0d: no update from the design", dumps, k));
        se = 0;
        sl = 0;
        sp = 0;
        marked = 0;
        used = 0;
      end else if (dumps[k] != "A" && power_bits[0].size() != ends) begin
        fail($sformatf("%s at %0d: interval ended early", dumps, k));
      end
    end
  endtask

  function automatic string text(int count, string unit);
    string s = "";
    repeat (count) s = {s, unit};
    return s;
  endfunction

  // One dump per interval on channel 0, each passing (P) or failing (F) the
  // code and carrier tests, with the lock bits expected after each interval.
  // The state changes to TRACK before interval track_at, and LOCK_IN and
  // LOCK_OUT change to the second pair before interval change_at.
  task automatic lock_sequence(string name, int lock_in, int lock_out, string code_tests, string carr_tests,
                               string code_locks, string carr_locks, int track_at = -1,
                               int change_at = -1, int new_in = 0, int new_out = 0);
    reg_loop0[31:0] = LOOP0_RST & ~32'h7000_0000;
    reg_loop1[31:0] = LOOP1_RST;
    reg_loop2[31:0] = {4'(lock_out), 4'(lock_in), LOOP2_RST[23:0]};
    seq_state[2:0] = IDLE;
    repeat (2) @(negedge clk);
    activate(0, PULL_IN);
    @(negedge clk);
    stale_dump(code_tests[0] == "P", carr_tests[0] == "P");
    if (pending[0] != 0) fail($sformatf("%s: the model used the stale first dump", name));
    for (int k = 0; k < code_tests.len(); k++) begin
      int v[6];
      real a = 3000.0;
      real phase = (carr_tests[k] == "P") ? 0.1 : 1.0;
      real side = (code_tests[k] == "P") ? 0.3 : 1.5;
      if (k == track_at) seq_state[2:0] = TRACK;
      if (k == change_at) begin
        reg_loop2[31:24] = {4'(new_out), 4'(new_in)};
        tb_loop_set_loop2(0, reg_loop2[31:0]);
      end
      v[0] = int'(side * a * $cos(phase));
      v[1] = int'(side * a * $sin(phase));
      v[2] = int'(a * $cos(phase));
      v[3] = int'(a * $sin(phase));
      v[4] = v[0];
      v[5] = v[1];
      dump_values(0, v);
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      repeat (60) @(negedge clk);
      if (pending[0] != 0) fail($sformatf("%s: no update for interval %0d", name, k));
      if (loop_code_lock[0] !== (code_locks[k] == "1") || loop_carr_lock[0] !== (carr_locks[k] == "1"))
        fail($sformatf("%s: locks %b%b after interval %0d, expected %s%s", name, loop_code_lock[0],
                       loop_carr_lock[0], k, code_locks.substr(k, k), carr_locks.substr(k, k)));
    end
  endtask

  // bit length of the scaling power at the dip against the interval before
  task automatic power_at_dip(int power_avg, int dip, int drop_min, int drop_max);
    int prior = power_bits[0][dip-1];
    int at = power_bits[0][dip];
    $display("POWER_AVG %0d: scaling power %0d bits before the dip, %0d at it", power_avg, prior, at);
    if (prior - at < drop_min || prior - at > drop_max)
      fail($sformatf("POWER_AVG %0d: scaling power fell by %0d bits at the dip, %0d to %0d expected",
                     power_avg, prior - at, drop_min, drop_max));
  endtask

  // both channels dump twice, gap cycles apart, once every period cycles
  task automatic run_pairs(int gap, int period, int count, int amp);
    in_pairs = 1'b1;
    for (int k = 0; k < count; k++) begin
      for (int t = 0; t < period; t++) begin
        @(negedge clk);
        {trk_dump_valid, trk_dump_half} = '0;
        if (t == 0 || t == gap) for (int c = 0; c < NCH; c++) dump(c, amp);
      end
    end
    @(negedge clk);
    {trk_dump_valid, trk_dump_half} = '0;
    repeat (120) @(negedge clk);
    in_pairs = 1'b0;
  endtask

  // Both channels dump with the given spacing. The phase offset between them
  // is random and can be zero.
  task automatic run_dumps(int spacing, int count, int amp, int skew = -1);
    int next[NCH];
    next[0] = 2 + rnd(0, 3);
    next[1] = next[0] + ((skew < 0) ? rnd(0, spacing - 1) : skew);
    for (int t = 0; t < count * spacing; t++) begin
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      for (int c = 0; c < NCH; c++) begin
        if (t == next[c]) begin
          dump(c, amp);
          next[c] = t + spacing + ((skew < 0) ? rnd(0, 1) : 0);
        end
      end
    end
    @(negedge clk);
    {trk_dump_valid, trk_dump_half} = '0;
    repeat (60) @(negedge clk);
  endtask

  // Both channels dump once every period cycles, with half dumps at the
  // offsets in half_at and dumps at those in whole_at (-1 for none).
  // Channel 1 runs skew cycles behind channel 0.
  task automatic run_split(int period, int count, int amp, int half_at[2], int whole_at[2], int skew);
    for (int t = 0; t < count * period + skew; t++) begin
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      for (int c = 0; c < NCH; c++) begin
        int u;
        u = t - c * skew;
        if (u >= 0 && u < count * period) begin
          for (int k = 0; k < 2; k++) begin
            if (u % period == half_at[k]) dump(c, amp, 1);
            if (u % period == whole_at[k]) dump(c, amp);
          end
        end
      end
    end
    @(negedge clk);
    {trk_dump_valid, trk_dump_half} = '0;
    repeat (120) @(negedge clk);
  endtask

  // Half dumps at the load of SF 13 with DUMP_LEN 7: a half dump after chip
  // 6, a dump one chip later, and a half dump and a dump gap cycles apart
  // half a symbol later. The first dump after activation is a half dump.
  task automatic half_load(int dumps_log2, int gap, int count, int amp, int skew);
    for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = IDLE;
    @(negedge clk);
    for (int c = 0; c < NCH; c++) begin
      random_regs(c, dumps_log2);
      activate(c, PULL_IN);
    end
    repeat (3) @(negedge clk);
    run_split(347, count, amp, '{0, 187}, '{27, 187 + gap}, skew);
  endtask

  initial begin
    int total;
    void'($urandom(11));
    reg_loop0 = '0;
    reg_loop1 = '0;
    reg_loop2 = '0;
    reg_sf = {NCH{15'd12}};
    reg_dump_len = '0;
    seq_state = '0;
    seq_abort = '0;
    ddc_doppler_fcw = '0;
    {trk_dump_valid, trk_dump_half} = '0;
    trk_early_i = '0;
    trk_early_q = '0;
    trk_prompt_i = '0;
    trk_prompt_q = '0;
    trk_late_i = '0;
    trk_late_q = '0;
    for (int c = 0; c < NCH; c++) begin
      forget(c);
      updates[c] = 0;
      aids[c] = 0;
      expect_aid[c] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // aiding outside tracking follows every Doppler word change
    for (int c = 0; c < NCH; c++) random_regs(c, 0);
    for (int k = 0; k < 6; k++) begin
      for (int c = 0; c < NCH; c++) begin
        ddc_doppler_fcw[c*32+:32] = $urandom;
        expect_aid[c] = tb_loop_aid(reg_loop2[c*32+:32], ddc_doppler_fcw[c*32+:32]);
        seq_state[c*3+:3] = (k < 3) ? FREQ_ACQ : CODE_SEARCH;
      end
      repeat (20) @(negedge clk);
    end
    for (int c = 0; c < NCH; c++)
    if (aids[c] != 6) fail($sformatf("ch%0d %0d aided offsets, expected 6", c, aids[c]));
    seq_state = '0;
    ddc_doppler_fcw[31:0] = 32'h0001_0000;
    repeat (10) @(negedge clk);
    if (aids[0] != 6) fail("aided offset written in IDLE");

    // worst load: both channels, one dump per interval, dumps 12 chips apart
    for (int c = 0; c < NCH; c++) begin
      random_regs(c, 0);
      ddc_doppler_fcw[c*32+:32] = $urandom;
      activate(c, PULL_IN);
    end
    repeat (3) @(negedge clk);
    run_dumps(320, 60, 1 << 19);

    // both at the shortest spacing the loop keeps up with
    for (int c = 0; c < NCH; c++) activate(c, TRACK);
    for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = IDLE;
    @(negedge clk);
    for (int c = 0; c < NCH; c++) begin
      random_regs(c, 0);
      activate(c, PULL_IN);
    end
    repeat (3) @(negedge clk);
    run_dumps(80, 100, 1 << 16);
    run_dumps(80, 50, 1 << 16, 0);
    run_dumps(80, 50, 1 << 16, 1);

    // pairs one chip apart, and at the closest spacing the loop keeps up with,
    // which leaves the second dump in the tracking unit's outputs
    run_pairs(27, 160, 30, 1 << 16);
    run_pairs(14, 160, 30, 1 << 16);

    // longer intervals, PULL_IN then TRACK without a restart
    for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = IDLE;
    @(negedge clk);
    for (int c = 0; c < NCH; c++) begin
      random_regs(c, 2);
      activate(c, PULL_IN);
    end
    repeat (3) @(negedge clk);
    run_dumps(150, 40, 1 << 12);
    for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = TRACK;
    run_dumps(150, 40, 1 << 12);

    // scaling power average with a prompt power dip of 1/8 amplitude, then a
    // zero prompt in the middle of a run and in the first interval
    for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = IDLE;
    @(negedge clk);
    foreach (power_avg_cases[i]) begin
      reg_loop0[31:0] = LOOP0_RST & ~32'h7000_0000 | 32'h2000_0000;
      reg_loop1[31:0] = LOOP1_RST | (32'(power_avg_cases[i]) << 29);
      reg_loop2[31:0] = LOOP2_RST;
      ddc_doppler_fcw[31:0] = 32'h0012_3456;
      seq_state[2:0] = IDLE;
      @(negedge clk);
      activate(0, PULL_IN);
      power_bits[0].delete();
      repeat (3) @(negedge clk);
      stale_dump(1'b0, 1'b0);
      carrier_dumps(16, 3000, 10, 375);
      power_at_dip(power_avg_cases[i], 10, power_avg_cases[i] == 0 ? 5 : 0,
                   power_avg_cases[i] == 0 ? 7 : 1);
    end
    for (int first = 0; first < 2; first++) begin
      reg_loop1[31:0] = LOOP1_RST | (first ? 32'(3) << 29 : 32'd0);
      seq_state[2:0] = IDLE;
      @(negedge clk);
      activate(0, TRACK);
      power_bits[0].delete();
      repeat (3) @(negedge clk);
      stale_dump(1'b0, 1'b0);
      carrier_dumps(8, 3000, -1, 0, first ? 0 : 4);
      if (power_bits[0][first ? 0 : 4] != 0)
        fail($sformatf("scaling power %0d bits in the zero prompt interval", power_bits[0][first ? 0 : 4]));
    end

    // An abort in TRACK with POWER_AVG above 0, after strong dumps, and then
    // weak dumps after the next activation. A scaling power or first-interval
    // flag left over from before the abort would move every word off the model.
    foreach (abort_avg_cases[i]) begin
      int prior_bits;
      reg_loop0[31:0] = LOOP0_RST & ~32'h7000_0000 | 32'h2000_0000;
      reg_loop1[31:0] = LOOP1_RST | (32'(abort_avg_cases[i]) << 29);
      reg_loop2[31:0] = LOOP2_RST;
      seq_state[2:0] = IDLE;
      @(negedge clk);
      activate(0, TRACK);
      repeat (3) @(negedge clk);
      stale_dump(1'b0, 1'b0);
      carrier_dumps(8, 1 << 20, -1, 0);
      if (pending[0] != 0) fail($sformatf("POWER_AVG %0d: %0d updates owed before the abort", abort_avg_cases[i],
                                          pending[0]));
      prior_bits = power_bits[0][$];
      reacquire(0);
      power_bits[0].delete();
      stale_dump(1'b0, 1'b0);
      carrier_dumps(8, 3000, -1, 0);
      if (power_bits[0].size() != 8)
        fail($sformatf("POWER_AVG %0d: %0d intervals after the abort, 8 expected", abort_avg_cases[i],
                       power_bits[0].size()));
      else
        $display("POWER_AVG %0d: scaling power %0d bits before the abort, %0d in the first interval after it",
                 abort_avg_cases[i], prior_bits, power_bits[0][0]);
    end

    // A full-scale stale dump first, into PULL_IN and into TRACK, with one
    // and eight dumps per interval, and the FLL on in both states. Case 4
    // also drives a dump in the activation cycle, which is not taken and so
    // is not the one discarded, and case 5 activates by dropping the abort.
    for (int i = 0; i < 6; i++) begin
      automatic int full[6] = '{0, 0, (1 << 23) - 1, 0, 0, 0};
      reg_loop0[31:0] = LOOP0_RST & ~32'h7000_0000 | (i[0] ? 32'h3000_0000 : 32'h0) | FLL_GAIN_ON |
                        32'h8000_0000;
      reg_loop1[31:0] = LOOP1_RST;
      reg_loop2[31:0] = LOOP2_RST;
      seq_state[2:0] = IDLE;
      @(negedge clk);
      if (i == 5) begin
        seq_abort[0] = 1'b1;
        seq_state[2:0] = PULL_IN;
        repeat (3) @(negedge clk);
        seq_abort[0] = 1'b0;
        activate(0, PULL_IN);
      end else begin
        activate(0, i[1] ? TRACK : PULL_IN);
        if (i == 4) drive_dump(0, full);
      end
      power_bits[0].delete();
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      stale_dump(1'b0, 1'b0);
      carrier_dumps(4, 3000, -1, 0);
      if (power_bits[0][0] > (i[0] ? 27 : 24))
        fail($sformatf("scaling power %0d bits in the first interval, the stale dump was summed",
                       power_bits[0][0]));
    end

    // lock detectors with mixed intervals: a failure before lock-in, a
    // locked run that survives failures and then loses lock, the largest
    // counts, and commits that lower LOCK_IN and LOCK_OUT below the count
    lock_sequence("lock-in boundary", 0, 0, "PPFPPPPF", "FFFPPPPF", "00000111", "00000011");
    lock_sequence("held then lost", 0, 1, "PPPPFPFPFFPFFPFFFFFFP", "PPPPFFFFFFFPFFPPPPFFF",
                  "000111111111111111100", "000111111111100001111", 10);
    lock_sequence("largest counts", 15, 15, {text(63, "P"), "FPP", text(63, "F"), "PFF"},
                  {text(5, "F"), text(64, "P"), "FFFF", text(59, "P")}, {text(65, "0"), text(66, "1"), "0"},
                  {text(68, "0"), text(64, "1")}, 80);
    lock_sequence("LOCK_IN lowered", 3, 0, "PPPPPPPPPPFPFFFF", "PPPPPPPPPPPPPPPP", "0000000000011110",
                  "0000000000111111", -1, 10, 1, 0);
    lock_sequence("LOCK_OUT lowered", 0, 3, "PPPPFFFFFFFFFFPF", "PPPPFFFFFFPFFPFF", "0001111111111110",
                  "0001111111111110", 6, 14, 0, 1);

    // FLL term at several dump lengths, in PULL_IN and in TRACK with FLL_TRACK
    foreach (fll_sf[i]) begin
      for (int tracking = 0; tracking < 2; tracking++) begin
        reg_loop0[31:0] = LOOP0_RST | FLL_GAIN_ON | (tracking ? 32'h8000_0000 : 32'd0);
        reg_loop1[31:0] = LOOP1_RST;
        reg_loop2[31:0] = LOOP2_RST;
        reg_sf[14:0] = 15'(fll_sf[i]);
        reg_dump_len[9:0] = 10'(fll_dump_len[i]);
        seq_state[2:0] = IDLE;
        @(negedge clk);
        activate(0, tracking ? TRACK : PULL_IN);
        repeat (3) @(negedge clk);
        stale_dump(1'b0, 1'b0);
        carrier_dumps(4, 3000, -1, 0);
      end
    end
    reg_sf[14:0] = 15'd12;
    reg_dump_len[9:0] = '0;

    // abort of channel 0 with its dump waiting, while channel 1 ends an interval
    seq_state[5:3] = IDLE;
    @(negedge clk);
    random_regs(1, 0);
    activate(1, PULL_IN);
    repeat (3) @(negedge clk);
    dump(1, 1 << 12);
    @(negedge clk);
    {trk_dump_valid, trk_dump_half} = '0;
    repeat (60) @(negedge clk);
    dump(0, 1 << 12);
    dump(1, 1 << 12);
    @(negedge clk);
    {trk_dump_valid, trk_dump_half} = '0;
    seq_abort[0] = 1'b1;
    pending[0] = 0;
    @(negedge clk);
    @(negedge clk);
    if (!loop_abort_ack[0]) fail("abort not acknowledged");
    if (loop_abort_ack[1]) fail("acknowledge on the other channel");
    seq_state[2:0] = FREQ_ACQ;
    repeat (40) @(negedge clk);
    if (pending[1] != 0) fail("channel 1 lost its update during the abort of channel 0");
    seq_abort[0] = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (loop_abort_ack[0]) fail("acknowledge held after the abort fell");
    if (loop_code_lock[0] || loop_carr_lock[0]) fail("locks survived the abort");
    expect_aid[0] = tb_loop_aid(reg_loop2[31:0], ddc_doppler_fcw[31:0]);
    repeat (20) @(negedge clk);

    // re-activation after the abort starts from the current Doppler word
    activate(0, PULL_IN);
    repeat (3) @(negedge clk);
    run_dumps(200, 20, 1 << 14);

    // Upsets in an interval-end job, a job inside an interval and an aiding
    // job. The other channel's results must still match the model, and the
    // faulted channel tracks again after its restart.
    begin
      int hit;
      int aids_before;
      for (int c = 0; c < NCH; c++) begin
        seq_state[c*3+:3] = IDLE;
        @(negedge clk);
        random_regs(c, 0);
        activate(c, PULL_IN);
      end
      repeat (3) @(negedge clk);
      dump(0, 1 << 14);
      dump(1, 1 << 14);
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      repeat (60) @(negedge clk);
      dump(0, 1 << 14);
      dump(1, 1 << 14);
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      upset_step("interval end job", 1'b0, 1'b1, 5'd18, 3, hit);
      repeat (60) @(negedge clk);
      if (pending[1-hit] != 0) fail("the other channel lost its update with the upset");
      reacquire(hit);
      run_dumps(200, 12, 1 << 14);

      for (int c = 0; c < NCH; c++) begin
        seq_state[c*3+:3] = IDLE;
        @(negedge clk);
        random_regs(c, 2);
        activate(c, PULL_IN);
      end
      repeat (3) @(negedge clk);
      @(negedge clk);
      dump(1, 1 << 14);
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      repeat (60) @(negedge clk);
      dump(1, 1 << 14);
      @(negedge clk);
      {trk_dump_valid, trk_dump_half} = '0;
      upset_step("inner job", 1'b0, 1'b0, 5'd5, 4, hit);
      reacquire(hit);
      run_dumps(150, 24, 1 << 12);

      expect_aid[0]  = tb_loop_aid(reg_loop2[31:0], ddc_doppler_fcw[31:0]);
      seq_state[2:0] = CODE_SEARCH;
      repeat (20) @(negedge clk);
      aids_before = aids[0];
      ddc_doppler_fcw[31:0] = $urandom;
      upset_step("aiding job", 1'b1, 1'b0, 5'd22, 4, hit);
      repeat (20) @(negedge clk);
      if (hit != 0 || aids[0] != aids_before) fail("aiding job not stopped by the upset");
      ddc_doppler_fcw[31:0] = $urandom;
      expect_aid[0] = tb_loop_aid(reg_loop2[31:0], ddc_doppler_fcw[31:0]);
      repeat (20) @(negedge clk);
      if (aids[0] != aids_before + 1) fail("no aided offset after the upset");
      activate(0, PULL_IN);
      repeat (3) @(negedge clk);
      run_dumps(150, 24, 1 << 12);
      if (illegal_seen != 3) fail($sformatf("%0d illegal states for 3 upsets", illegal_seen));
    end

    // Half dumps. Intervals of one dump and of four, a half dump and its
    // dump 14 cycles (the closest the loop keeps up with) and one chip apart
    // on both channels at once and skewed, and a run of whole dumps after
    // the last half dump, as when symbol sync locks between a half dump and
    // its dump.
    foreach (half_gaps[i]) begin
      half_load(0, half_gaps[i], 24, 1 << 16, 0);
      half_load(2, half_gaps[i], 24, 1 << 16, rnd(1, 346));
      for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = TRACK;
      run_dumps(347, 8, 1 << 16);
    end
    half_load(0, 14, 24, 1 << 14, 1);

    // split pairs only, half dumps at several places in the dump
    for (int c = 0; c < NCH; c++) seq_state[c*3+:3] = IDLE;
    @(negedge clk);
    for (int c = 0; c < NCH; c++) begin
      random_regs(c, 1);
      activate(c, PULL_IN);
    end
    repeat (3) @(negedge clk);
    run_split(320, 30, 1 << 16, '{160, -1}, '{0, -1}, rnd(0, 319));
    run_split(320, 30, 1 << 16, '{20, -1}, '{0, -1}, rnd(0, 319));
    run_split(320, 30, 1 << 16, '{300, -1}, '{0, -1}, rnd(0, 319));

    // Half dumps as the first dumps after activation, then a whole dump, all
    // built to flip the code and carrier tests if they were used, then a
    // steady carrier with half dumps, in one-dump and eight-dump intervals
    for (int i = 0; i < 4; i++) begin
      reg_loop0[31:0] = LOOP0_RST & ~32'h7000_0000 | (i[0] ? 32'h3000_0000 : 32'h0);
      reg_loop1[31:0] = LOOP1_RST;
      reg_loop2[31:0] = LOOP2_RST;
      seq_state[2:0] = IDLE;
      @(negedge clk);
      activate(0, i[1] ? TRACK : PULL_IN);
      power_bits[0].delete();
      repeat (3) @(negedge clk);
      stale_dump(1'b1, 1'b1, 1'b1);
      stale_dump(1'b0, 1'b1, 1'b1);
      stale_dump(1'b1, 1'b1);
      carrier_dumps(6, 3000, -1, 0, -1, 1'b1);
      if (power_bits[0].size() != 6) fail($sformatf("%0d intervals after a half dump first, 6 expected",
                                                    power_bits[0].size()));
    end

    // A half dump before activation, then an abort after a half dump that
    // marked the interval. Neither mark may reach the first interval after
    // the activation, which has whole dumps only.
    reg_loop0[31:0] = LOOP0_RST & ~32'h7000_0000;
    seq_state[2:0] = IDLE;
    @(negedge clk);
    stale_dump(1'b1, 1'b1, 1'b1);
    activate(0, PULL_IN);
    repeat (3) @(negedge clk);
    stale_dump(1'b0, 1'b0);
    carrier_dumps(4, 3000, -1, 0, -1, 1'b1);
    stale_dump(1'b1, 1'b1, 1'b1);
    reacquire(0);
    stale_dump(1'b0, 1'b0);
    carrier_dumps(4, 3000, -1, 0);

    // intervals with and without half dumps back to back, half dumps first
    // after activation, and an abort in a marked interval, against code
    // errors worked out by hand
    split_by_hand(0, "hhhw HW W HW HW W HW H A w W HW W HW");
    if (tb_loop_code_lock(0) != 1) fail("no code lock in the model after four passing intervals by hand");
    split_by_hand(1, "hw HWW WW WHW WW HWW H A hhw WW");
    split_by_hand(2, "w HWHWWHW WWWW WHWWW HW A w WWWW");

    total = updates[0] + updates[1];
    $display("loop updates %0d and %0d, worst dump to update latency %0d cycles, %0d in the pairs", updates[0],
             updates[1], latency_max, pair_latency_max);
    for (int c = 0; c < NCH; c++)
    if (pending[c] != 0) fail($sformatf("ch%0d %0d updates missing", c, pending[c]));
    if (total < 300) fail("too few updates");
    if (latency_max > 80) fail("update latency over three chips");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
