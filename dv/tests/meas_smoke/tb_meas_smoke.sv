// Measurement latch alone: trigger timing, coincident triggers, queue and drops, resets
module tb_meas_smoke;

  localparam longint WATCHDOG = 200_000;
  localparam int SOAK_CYCLES = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] reg_meas_ctrl = 2'b00;
  logic [31:0] reg_meas_period = 32'd81920;
  logic reg_meas_trig = 1'b0;
  logic core_meas_trig = 1'b0;
  logic [63:0] trk_code_epoch;
  logic [19:0] trk_code_chip;
  logic [63:0] trk_code_frac;
  logic [127:0] ddc_dop_phase;
  logic [63:0] ddc_doppler_fcw;
  logic [5:0] seq_state;
  logic [1:0] seq_srst = 2'b00;
  logic [1:0] loop_code_lock;
  logic [1:0] loop_carr_lock;
  logic [1:0] fsy_lock;
  logic [9:0] tx_code_chip;
  logic [31:0] tx_code_frac;
  logic [31:0] tx_code_epoch;
  logic tx_slaved;
  logic [31:0] car_phase;
  logic [31:0] car_src_word;
  logic [11:0] car_residue;
  logic car_follow;
  logic car_pending;
  logic reg_coh_en;
  logic reg_coh_ch;
  logic meas_rec_valid;
  logic [607:0] meas_rec_data;
  logic dma_meas_ready = 1'b0;
  logic [607:0] meas_snapshot;
  logic [15:0] meas_seq;
  logic [31:0] meas_drop_count;
  logic meas_evt_record;
  logic meas_evt_drop;
  logic meas_illegal;

  logic small_rec_valid;
  logic [607:0] small_rec_data;
  logic [607:0] small_snapshot;
  logic [15:0] small_seq;
  logic [31:0] small_drop_count;
  logic small_evt_record;
  logic small_evt_drop;
  logic small_illegal;

  always #5 clk = ~clk;

  gb_meas #(.NCH(2)) dut (.*);

  // one-channel build on the same inputs, channel 0 only
  gb_meas #(
      .NCH(1)
  ) dut_small (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(reg_meas_ctrl),
      .reg_meas_period(reg_meas_period),
      .reg_meas_trig(reg_meas_trig),
      .core_meas_trig(core_meas_trig),
      .trk_code_epoch(trk_code_epoch[31:0]),
      .trk_code_chip(trk_code_chip[9:0]),
      .trk_code_frac(trk_code_frac[31:0]),
      .ddc_dop_phase(ddc_dop_phase[63:0]),
      .ddc_doppler_fcw(ddc_doppler_fcw[31:0]),
      .seq_state(seq_state[2:0]),
      .seq_srst(seq_srst[0]),
      .loop_code_lock(loop_code_lock[0]),
      .loop_carr_lock(loop_carr_lock[0]),
      .fsy_lock(fsy_lock[0]),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(small_rec_valid),
      .meas_rec_data(small_rec_data),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(small_snapshot),
      .meas_seq(small_seq),
      .meas_drop_count(small_drop_count),
      .meas_evt_record(small_evt_record),
      .meas_evt_drop(small_evt_drop),
      .meas_illegal(small_illegal)
  );

  // sample number, counted from reset
  longint cycle;
  longint total = 0;
  int errors = 0;
  logic [31:0] rng = 32'h2468_ACE1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    total <= total + 1;
    rng   <= {rng[30:0], rng[31] ^ rng[21] ^ rng[1] ^ rng[0]};
    if (total > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // Phase inputs as fixed functions of the sample number
  function automatic logic [31:0] f_epoch(longint s, int c);
    return 32'(s * 7 + 1000 * c);
  endfunction
  function automatic logic [9:0] f_chip(longint s, int c);
    return 10'((s + 100 * c) % 1023);
  endfunction
  function automatic logic [31:0] f_frac(longint s, int c);
    return 32'(s) * 32'h0123_4567 + 32'(c) * 32'h1111_0000;
  endfunction
  function automatic logic [63:0] f_dphase(longint s, int c);
    return {32'(s) ^ 32'hA5A5_0000 ^ 32'(c), 32'(s) * 32'h9E37_79B9};
  endfunction
  function automatic logic [31:0] f_doppler(longint s, int c);
    return ~32'(s) + 32'(c) * 32'h0001_0000;
  endfunction
  function automatic logic [2:0] f_state(longint s, int c);
    return 3'((s + c) % 7);
  endfunction
  function automatic logic f_lock(longint s, int c, int which);
    return 1'(s >> (3 + which + c));
  endfunction
  function automatic logic [31:0] f_car_phase(longint s);
    return 32'(s) * 32'h3C6E_F372 + 32'h0BAD_F00D;
  endfunction
  function automatic logic [31:0] f_car_word(longint s);
    return 32'(s) ^ 32'h5EED_0000;
  endfunction
  function automatic logic [11:0] f_car_residue(longint s);
    return 12'((s * 37) % 4095);
  endfunction
  function automatic logic [3:0] f_car_flags(longint s);
    return 4'(s >> 2) ^ 4'(s >> 7);
  endfunction

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      trk_code_epoch[c*32+:32] = f_epoch(cycle, c);
      trk_code_chip[c*10+:10] = f_chip(cycle, c);
      trk_code_frac[c*32+:32] = f_frac(cycle, c);
      ddc_dop_phase[c*64+:64] = f_dphase(cycle, c);
      ddc_doppler_fcw[c*32+:32] = f_doppler(cycle, c);
      seq_state[c*3+:3] = f_state(cycle, c);
      loop_code_lock[c] = f_lock(cycle, c, 0);
      loop_carr_lock[c] = f_lock(cycle, c, 1);
      fsy_lock[c] = f_lock(cycle, c, 2);
    end
    tx_code_chip  = 10'((cycle * 3) % 1023);
    tx_code_frac  = 32'(cycle) << 20;
    tx_code_epoch = 32'(cycle) * 32'd5 + 32'd77;
    tx_slaved     = cycle[6];
    car_phase     = f_car_phase(cycle);
    car_src_word  = f_car_word(cycle);
    car_residue   = f_car_residue(cycle);
    {reg_coh_en, car_follow, car_pending, reg_coh_ch} = f_car_flags(cycle);
  end

  // Record expected for sample s from the record layout of the interface
  function automatic logic [607:0] expect_record(longint s, logic [2:0] src, logic [1:0] srst,
                                                 logic [31:0] drops, logic [15:0] seq,
                                                 int channels);
    logic [607:0] r;
    logic [ 47:0] time48;
    logic [ 31:0] frac;
    r = '0;
    time48 = 48'(s);
    r[0+:32] = time48[31:0];
    r[32+:32] = {13'd0, src, time48[47:32]};
    for (int c = 0; c < channels; c++) begin
      frac = f_frac(s, c);
      r[(2+5*c)*32+:32] = f_epoch(s, c);
      r[(3+5*c)*32+:32] = {
        1'b1,
        srst[c],
        f_lock(s, c, 2) & ~srst[c],
        f_lock(s, c, 1) & ~srst[c],
        f_lock(s, c, 0) & ~srst[c],
        f_state(s, c),
        frac[31:24],
        6'd0,
        f_chip(s, c)
      };
      r[(4+5*c)*32+:32] = f_dphase(s, c) >> 32;
      r[(5+5*c)*32+:32] = 32'(f_dphase(s, c));
      r[(6+5*c)*32+:32] = f_doppler(s, c);
    end
    r[12*32+:32] = {s[6], 7'd0, 8'(32'(s) << 20 >> 24), 6'd0, 10'((s * 3) % 1023)};
    r[13*32+:32] = 32'(s) * 32'd5 + 32'd77;
    r[14*32+:32] = {16'd0, drops[15:0]};
    r[15*32+:32] = {16'd0, seq};
    r[16*32+:32] = f_car_phase(s);
    r[17*32+:32] = f_car_word(s);
    r[18*32+:32] = {f_car_flags(s), 16'd0, f_car_residue(s)};
    if (channels < 2) r[18*32+28] = 1'b0;
    return r;
  endfunction

  // reference triggers, queue and counters
  class latch_model;
    int channels;
    logic [31:0] count;
    logic prev;
    logic [2:0] src;
    logic [607:0] queue[$];
    logic [607:0] snap;
    logic [15:0] seq;
    logic [31:0] drops;
    logic evt_record;
    logic evt_drop;

    function new(int n);
      channels = n;
      clear();
    endfunction

    function void clear();
      count = 0;
      prev  = 0;
      src   = 0;
      queue.delete();
      snap = '0;
      seq = 0;
      drops = 0;
      evt_record = 0;
      evt_drop = 0;
    endfunction

    // one clock edge, with the inputs of the cycle that it ends
    function void step(longint s, logic [1:0] ctrl, logic [31:0] period, logic trig, logic ext,
                       logic ready, logic [1:0] srst);
      logic epoch;
      logic edge_seen;
      logic full;
      logic pop;
      logic [607:0] rec;
      epoch = ctrl[0] && ({1'b0, count} + 33'd1 >= {1'b0, period});
      edge_seen = ctrl[1] && ext && !prev;
      full = queue.size() >= 2;
      pop = queue.size() > 0 && ready;
      evt_record = 0;
      evt_drop = 0;
      if (src != 0) begin
        if (full) begin
          drops = drops + 1;
          evt_drop = 1;
        end else begin
          seq = seq + 1;
          rec = expect_record(s, src, srst, drops, seq, channels);
          evt_record = 1;
        end
      end
      if (pop) void'(queue.pop_front());
      if (evt_record) begin
        queue.push_back(rec);
        snap = rec;
      end
      count = (!ctrl[0] || epoch) ? 32'd0 : count + 32'd1;
      prev  = ext;
      src   = {trig, edge_seen, epoch};
    endfunction
  endclass

  latch_model model = new(2);
  latch_model model_small = new(1);
  bit compare_on = 1'b1;

  task automatic compare(string name, latch_model m, logic valid, logic [607:0] data,
                         logic [607:0] snap, logic [15:0] seq, logic [31:0] drops, logic evt_rec,
                         logic evt_drop, logic illegal);
    logic exp_valid;
    exp_valid = m.queue.size() > 0;
    if (valid !== exp_valid || (exp_valid && data !== m.queue[0]) || snap !== m.snap ||
        seq !== m.seq || drops !== m.drops || evt_rec !== m.evt_record ||
        evt_drop !== m.evt_drop || illegal !== 1'b0) begin
      if (errors < 20)
        $error(
            "%s cycle %0d: valid %0b/%0b seq %0d/%0d drops %0d/%0d events %0b%0b/%0b%0b illegal %0b snapshot %0s data %0s",
            name,
            cycle,
            valid,
            exp_valid,
            seq,
            m.seq,
            drops,
            m.drops,
            evt_rec,
            evt_drop,
            m.evt_record,
            m.evt_drop,
            illegal,
            snap === m.snap ? "ok" : "wrong",
            (!exp_valid || data === m.queue[0]) ? "ok" : "wrong"
        );
      errors++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.clear();
      model_small.clear();
    end else if (compare_on) begin
      compare("two channels", model, meas_rec_valid, meas_rec_data, meas_snapshot, meas_seq,
              meas_drop_count, meas_evt_record, meas_evt_drop, meas_illegal);
      compare("one channel", model_small, small_rec_valid, small_rec_data, small_snapshot,
              small_seq, small_drop_count, small_evt_record, small_evt_drop, small_illegal);
      model.step(cycle, reg_meas_ctrl, reg_meas_period, reg_meas_trig, core_meas_trig,
                 dma_meas_ready, seq_srst);
      model_small.step(cycle, reg_meas_ctrl, reg_meas_period, reg_meas_trig, core_meas_trig,
                       dma_meas_ready, {1'b0, seq_srst[0]});
    end
  end

  // Directed checks
  function automatic longint record_time(logic [607:0] r);
    return longint'({r[32+:16], r[0+:32]});
  endfunction

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("cycle %0d: %s", cycle, what);
      errors++;
    end
  endtask

  // wait for the next record event and return the time latched
  task automatic next_record(output longint when, output longint latched, input int limit);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!meas_evt_record && waited < limit);
    when = cycle;
    latched = record_time(meas_snapshot);
    check(meas_evt_record, "no record within the limit");
    check(meas_snapshot[15*32+:16] == meas_seq, "snapshot word 15 differs from MEAS_SEQ");
    check(meas_snapshot == expect_record(
          latched,
          meas_snapshot[48+:3],
          {meas_snapshot[(3+5)*32+30], meas_snapshot[3*32+30]},
          meas_snapshot[14*32+:32],
          meas_seq,
          2
          ), "snapshot fields are not those of its own sample");
  endtask

  task automatic reg_pulse();
    reg_meas_trig <= 1'b1;
    @(posedge clk);
    reg_meas_trig <= 1'b0;
  endtask

  task automatic hard_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  longint d;
  longint s;
  longint when;
  longint latched;
  longint ext_high;

  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // the first cycles after reset
    @(posedge clk);
    check(cycle == 0, "cycle numbering");
    check(!meas_rec_valid && meas_seq == 0 && meas_drop_count == 0 && meas_snapshot == '0,
          "state after reset");
    check(dut.meas_time == 48'd0, "sample counter is not 0 in cycle 0");
    @(posedge clk);
    check(dut.meas_time == 48'd1, "sample counter is not 1 in cycle 1");
    dma_meas_ready <= 1'b1;

    // register trigger: pulse in cycle d latches sample d + 1
    repeat (3) @(posedge clk);
    d = cycle + 1;
    reg_pulse();
    next_record(when, latched, 10);
    check(latched == d + 1 && when == d + 2, $sformatf(
          "register trigger at %0d latched %0d", d, latched));
    check(meas_snapshot[48+:3] == 3'b100, "register source bit");
    check(meas_seq == 1, "first record has sequence number 1");

    // external trigger: edge of the synchronized level in cycle d latches d + 1
    reg_meas_ctrl <= 2'b10;
    repeat (3) @(posedge clk);
    d = cycle + 1;
    core_meas_trig <= 1'b1;
    next_record(when, latched, 10);
    check(latched == d + 1, $sformatf("external edge at %0d latched %0d", d, latched));
    check(meas_snapshot[48+:3] == 3'b010, "external source bit");
    @(posedge clk);
    core_meas_trig <= 1'b0;

    // a level that is already high when the trigger is enabled takes nothing
    reg_meas_ctrl  <= 2'b00;
    core_meas_trig <= 1'b1;
    repeat (3) @(posedge clk);
    reg_meas_ctrl <= 2'b10;
    repeat (10) @(posedge clk);
    check(meas_seq == 2, "enable while high took a record");
    core_meas_trig <= 1'b0;
    repeat (2) @(posedge clk);
    // disabled edge takes nothing
    reg_meas_ctrl  <= 2'b00;
    core_meas_trig <= 1'b1;
    repeat (3) @(posedge clk);
    core_meas_trig <= 1'b0;
    repeat (5) @(posedge clk);
    check(meas_seq == 2, "disabled external edge took a record");

    // periodic: first 1 in cycle s gives records at s + kP
    reg_meas_period <= 32'd40;
    reg_meas_ctrl   <= 2'b01;
    s = cycle + 1;
    for (int k = 1; k <= 3; k++) begin
      next_record(when, latched, 100);
      check(latched == s + 40 * k, $sformatf(
            "periodic record %0d at %0d, expected %0d", k, latched, s + 40 * k));
      check(meas_snapshot[48+:3] == 3'b001, "periodic source bit");
    end

    // a shorter period written mid-count fires at once
    repeat (25) @(posedge clk);
    d = cycle + 1;
    reg_meas_period <= 32'd10;
    next_record(when, latched, 20);
    check(latched == d + 1, $sformatf("period shortened in %0d, latched %0d", d, latched));
    next_record(when, latched, 20);
    check(latched == d + 11, "period 10 after the shortened one");

    // periods 1 and 0 take a record in every cycle while the DMA keeps up
    for (int p = 1; p >= 0; p--) begin
      reg_meas_ctrl   <= 2'b00;
      reg_meas_period <= 32'(p);
      repeat (4) @(posedge clk);
      reg_meas_ctrl <= 2'b01;
      s = cycle + 1;
      next_record(when, latched, 5);
      check(latched == s + 1, $sformatf("period %0d first record", p));
      for (int k = 0; k < 8; k++) begin
        @(posedge clk);
        check(meas_evt_record && record_time(meas_snapshot) == latched + k + 1, $sformatf(
              "period %0d record in every cycle", p));
      end
    end
    reg_meas_ctrl <= 2'b00;
    repeat (4) @(posedge clk);

    // all three triggers in one detect cycle make one record
    reg_meas_period <= 32'd30;
    reg_meas_ctrl   <= 2'b11;
    s = cycle + 1;
    repeat (29) @(posedge clk);
    check(cycle == s + 28, "coincidence set-up");
    reg_meas_trig  <= 1'b1;
    core_meas_trig <= 1'b1;
    @(posedge clk);
    reg_meas_trig <= 1'b0;
    d = s + 29;
    next_record(when, latched, 5);
    check(latched == d + 1 && meas_snapshot[48+:3] == 3'b111, $sformatf(
          "coincident triggers: latched %0d sources %03b", latched, meas_snapshot[48+:3]));
    @(posedge clk);
    check(!meas_evt_record, "coincident triggers made a second record");
    core_meas_trig <= 1'b0;
    reg_meas_ctrl  <= 2'b00;
    repeat (4) @(posedge clk);

    // queue full: two records wait, the next two triggers are dropped
    dma_meas_ready <= 1'b0;
    begin
      logic [15:0] seq0;
      logic [31:0] drop0;
      seq0  = meas_seq;
      drop0 = meas_drop_count;
      for (int k = 0; k < 4; k++) begin
        reg_pulse();
        repeat (2) @(posedge clk);
      end
      repeat (2) @(posedge clk);
      check(meas_seq == seq0 + 2 && meas_drop_count == drop0 + 2,
            "two records then two drops with the queue full");
      check(meas_rec_valid, "queue holds records");
      // a take cycle that starts full drops even with the DMA taking a record
      reg_pulse();
      dma_meas_ready <= 1'b1;
      @(posedge clk);
      dma_meas_ready <= 1'b0;
      @(posedge clk);
      check(meas_evt_drop && meas_drop_count == drop0 + 3, "full queue with a take still drops");
      dma_meas_ready <= 1'b1;
      repeat (4) @(posedge clk);
      check(!meas_rec_valid, "queue drained");
      reg_pulse();
      next_record(when, latched, 5);
      check(meas_snapshot[14*32+:32] == 32'(drop0 + 3), "drop count field");
    end

    // soft reset of channel 1: its locks read 0 and bit 30 is set
    seq_srst <= 2'b10;
    repeat (2) @(posedge clk);
    reg_pulse();
    next_record(when, latched, 5);
    check(meas_snapshot[(3+5)*32+30] && meas_snapshot[(3+5)*32+27+:3] == 3'b000,
          "channel in soft reset latched with locks");
    check(meas_snapshot[(3+5)*32+24+:3] == f_state(latched, 1), "state of a channel in soft reset");
    check(small_snapshot[7*32+:5*32] == '0, "absent channel words are not zero");
    seq_srst <= 2'b00;

    // random soak against the reference
    for (int k = 0; k < SOAK_CYCLES; k++) begin
      @(posedge clk);
      reg_meas_trig  <= rng[9:6] == 4'd0;
      dma_meas_ready <= rng[12:11] != 2'b00 && rng[13];
      if (rng[20:15] == 6'd0) reg_meas_ctrl <= rng[22:21];
      if (rng[30:23] == 8'd0) reg_meas_period <= {28'd0, rng[4:1]} + {31'd0, rng[5]};
      if (ext_high > 0) ext_high--;
      else if (rng[3:2] == 2'b00) begin
        core_meas_trig <= !core_meas_trig;
        ext_high = 1 + rng[27:25];
      end
      if (rng[31:26] == 6'd0) seq_srst <= rng[1:0];
    end
    check(meas_seq > 1000 && meas_drop_count > 100, $sformatf(
          "soak took %0d records and %0d drops", meas_seq, meas_drop_count));
    reg_meas_trig  <= 1'b0;
    reg_meas_ctrl  <= 2'b00;
    core_meas_trig <= 1'b0;
    seq_srst       <= 2'b00;

    // hard reset with records queued, then a trigger in cycle 0
    dma_meas_ready <= 1'b0;
    reg_pulse();
    reg_pulse();
    repeat (3) @(posedge clk);
    check(meas_rec_valid, "records queued before the hard reset");
    hard_reset(3);
    reg_meas_trig <= 1'b1;
    @(posedge clk);
    reg_meas_trig <= 1'b0;
    check(
        cycle == 0 && !meas_rec_valid && meas_seq == 0 && meas_drop_count == 0 &&
          meas_snapshot == '0,
        "hard reset did not clear the latch");
    next_record(when, latched, 5);
    check(latched == 1 && meas_seq == 1 && when == 2, "trigger in the first cycle after reset");

    // an upset of one counter copy is outvoted
    @(negedge clk);
    dut.u_meas_time.copy1 = dut.u_meas_time.copy1 ^ 48'h0000_8000_0001;
    reg_pulse();
    next_record(when, latched, 5);
    check(latched == when - 1, "record time after an upset of one copy");

    // a pointer distance of 3, here from all three copies of the head, is
    // flagged for one cycle and empties the queue
    compare_on = 1'b0;
    dma_meas_ready <= 1'b0;
    reg_pulse();
    repeat (3) @(posedge clk);
    @(negedge clk);
    dut.u_meas_queue_head.copy0 = dut.meas_queue_tail + 2'd1;
    dut.u_meas_queue_head.copy1 = dut.meas_queue_tail + 2'd1;
    dut.u_meas_queue_head.copy2 = dut.meas_queue_tail + 2'd1;
    @(posedge clk);
    check(meas_illegal && !meas_rec_valid, "illegal queue state not flagged");
    @(posedge clk);
    check(!meas_illegal && !meas_rec_valid && dut.meas_queue_count == 2'd0,
          "queue not empty after the illegal state");

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
