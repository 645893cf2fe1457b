// Symbol sync at low chip SNR against the model
module tb_symsync_snr;

  import "DPI-C" function void sss_open(int seed, real chip_snr_db, int sf, int true_edge);
  import "DPI-C" function void sss_move_edge(int chips);
  import "DPI-C" function int sss_edge();
  import "DPI-C" function int sss_chip();
  import "DPI-C" function real sss_step();
  import "DPI-C" function void sss_model_restart(int sf, int hist_log2, int sym_passes);
  import "DPI-C" function int sss_model_chip(int value);
  import "DPI-C" function int sss_model_lock();
  import "DPI-C" function void sss_model_hold();
  import "DPI-C" function int sss_model_edge();
  import "DPI-C" function int sss_model_boundaries();
  import "DPI-C" function void sss_model_trials(int seed, real chip_snr_db, int sf, int hist_log2, int sym_passes,
                                                int trials, int recovery_symbols);

  // the design's histogram depth, not the shorter one of the other unit test
  localparam int HIST_LOG2 = 6;
  localparam int CHIP_CYCLES = 26;
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_srst = 1'b0;
  logic reg_commit_apply = 1'b0;
  logic [14:0] reg_sf = 15'd12;
  logic [2:0] reg_sym_passes = 3'(gb_regs_pkg::REG_CH_SF_RST >> gb_regs_pkg::SF_SYM_PASSES_LSB);
  logic [2:0] seq_state = IDLE;
  logic [10:0] reg_frame_len = 11'd1024;
  logic [3:0] reg_resync = 4'd8;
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
      .loop_carr_lock(1'b1),
      .reg_frame_len(reg_frame_len),
      .reg_resync(reg_resync),
      .fsy_lock(1'b0),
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
  int pulses = 0;
  int pulses_expected = 0;

  always @(posedge clk) if (sym_resync) pulses++;

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $error("%s", text);
  endtask

  // Recovery count of the specification, with frame lock always low here:
  // symbols sent in TRACK while locked, R periods of 16L + 64 symbols.
  int rec_symbols = 0;
  int rec_periods = 0;

  function automatic int period_symbols();
    int frame_len;
    frame_len = reg_frame_len < 8 ? 8 : reg_frame_len > 1024 ? 1024 : int'(reg_frame_len);
    return 16 * frame_len + 64;
  endfunction

  function automatic bit rec_count(bit sent, bit locked);
    if (reg_resync == 0 || seq_state != TRACK || !locked) begin
      rec_symbols = 0;
      rec_periods = 0;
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

  // One chip into the design and the model, outputs compared the cycles
  // after. A due recovery drops the model's edge before the next chip. Chips
  // come every CHIP_CYCLES cycles, the rate in use, so the lock is checked
  // after the edge decision of the chip's level is done.
  task automatic chip(int value);
    int boundaries, out, locked;
    bit due;
    @(negedge clk);
    trk_desp_valid = 1'b1;
    trk_desp_i = value[4:0];
    trk_desp_q = 5'd1;
    boundaries = sss_model_boundaries();
    locked = sss_model_lock();
    out = sss_model_chip(value);
    due = rec_count(out >= 0, locked != 0);
    @(negedge clk);
    trk_desp_valid = 1'b0;
    if (sym_boundary != (sss_model_boundaries() != boundaries))
      fail($sformatf("boundary %0d, model %0d", sym_boundary, sss_model_boundaries() != boundaries));
    @(negedge clk);
    if (sym_valid != (out >= 0)) fail($sformatf("soft valid %0d, model %0d", sym_valid, out));
    else if (sym_valid && sym_soft != out[2:0]) fail($sformatf("soft %0d, model %0d", sym_soft, out));
    @(negedge clk);
    if (sym_resync != due) fail($sformatf("recovery pulse %0d, expected %0d", sym_resync, due));
    if (due) begin
      sss_model_hold();
      pulses_expected++;
    end
    repeat (CHIP_CYCLES - 4) @(negedge clk);
    if (sym_lock != (sss_model_lock() != 0)) fail($sformatf("lock %0d, model %0d", sym_lock, sss_model_lock()));
  endtask

  function automatic int edge_error(int sf);
    int error;
    error = ((sss_model_edge() - sss_edge()) % sf + sf) % sf;
    if (error > sf / 2) error -= sf;
    return error;
  endfunction

  // From a wrong-edge lock in TRACK to the recovery pulse and on to the next
  // lock. Returns the symbols to the pulse and from the pulse to the lock.
  task automatic recover(int sf, output int to_pulse, output int to_lock);
    int chips, seen;
    seen = pulses;
    for (chips = 0; pulses == seen && chips < sf * (int'(reg_resync) * period_symbols() + 2); chips++)
      chip(sss_chip());
    to_pulse = chips / sf;
    if (pulses == seen) fail($sformatf("no recovery pulse within %0d symbols", to_pulse));
    for (chips = 0; !sym_lock && chips < 1000 * sf; chips++) chip(sss_chip());
    to_lock = chips / sf;
  endtask

  // One trial from a restart to lock. The edge error is the model's edge
  // against the true one, because the design's boundaries follow the model's.
  // With recovery on, a lock more than one chip off is taken into TRACK with
  // frame lock low, as frame sync could not lock on it, and recovered up to
  // four times.
  task automatic trial(int sf, real snr, int index, int limit_symbols, bit recovery);
    int true_edge, error, chips, to_pulse, to_lock;
    true_edge = $urandom_range(0, sf - 1);
    reg_sf = sf[14:0];
    seq_state = IDLE;
    repeat (3) @(negedge clk);
    seq_state = PULL_IN;
    sss_open(index, snr, sf, true_edge);
    sss_model_restart(sf, HIST_LOG2, int'(reg_sym_passes));
    for (chips = 0; chips < limit_symbols * sf && !sym_lock; chips++) chip(sss_chip());
    if (!sym_lock) begin
      $display("TRIAL symsync sf %0d snr %0.1f passes %0d index %0d symbols %0d edge_error none NOLOCK", sf, snr,
               reg_sym_passes, index, chips / sf);
      return;
    end
    error = edge_error(sf);
    $display("TRIAL symsync sf %0d snr %0.1f passes %0d index %0d symbols %0d edge_error %0d LOCK", sf, snr,
             reg_sym_passes, index, chips / sf, error);
    seq_state = TRACK;
    for (int attempt = 0; recovery && (error > 1 || error < -1) && attempt < 4 && errors == 0; attempt++) begin
      recover(sf, to_pulse, to_lock);
      $display("RECOVERY symsync sf %0d snr %0.1f passes %0d index %0d attempt %0d edge_error %0d pulse_symbols %0d relock_symbols %0d new_error %0d %s",
               sf, snr, reg_sym_passes, index, attempt, error, to_pulse, to_lock, edge_error(sf),
               sym_lock ? "LOCK" : "NOLOCK");
      error = sym_lock ? edge_error(sf) : sf;
    end
  endtask

  // A lock in PULL_IN, then TRACK with the sent symbol timing moved by six
  // chips, so the edge is wrong whatever the search found. The pulse must
  // come after exactly R * P sent symbols and the search run again.
  task automatic forced_trial(real snr, int index);
    int to_pulse, to_lock, chips;
    reg_sf = 15'd12;
    seq_state = IDLE;
    repeat (3) @(negedge clk);
    seq_state = PULL_IN;
    sss_open(index, snr, 12, 4);
    sss_model_restart(12, HIST_LOG2, int'(reg_sym_passes));
    for (chips = 0; chips < 1000 * 12 && !sym_lock; chips++) chip(sss_chip());
    if (!sym_lock) fail("forced trial: no lock in PULL_IN");
    // to the first chip of a symbol as the design counts them
    while (chips % 12 != sss_model_edge()) begin
      chip(sss_chip());
      chips++;
    end
    seq_state = TRACK;
    sss_move_edge(6);
    recover(12, to_pulse, to_lock);
    if (to_pulse != int'(reg_resync) * period_symbols())
      fail($sformatf("forced trial: pulse after %0d symbols, expected %0d", to_pulse,
                     int'(reg_resync) * period_symbols()));
    $display("FORCED symsync sf 12 snr %0.1f edge moved by 6: pulse after %0d symbols, lock %0d symbols later, edge error %0d %s",
             snr, to_pulse, to_lock, edge_error(12), sym_lock ? "LOCK" : "NOLOCK");
  endtask

  int trials12 = 3;
  int trials2046 = 1;
  int trials30690 = 0;
  int recovery_passes = -1;
  int model_trials = 200;
  int first = 0;
  int recovery = 0;
  int frame_len = 1024;
  int resync = 8;
  int sym_passes;
  real snrs[$];

  initial begin
    void'($value$plusargs("trials12=%d", trials12));
    void'($value$plusargs("trials2046=%d", trials2046));
    void'($value$plusargs("trials30690=%d", trials30690));
    void'($value$plusargs("recovery_passes=%d", recovery_passes));
    void'($value$plusargs("model_trials=%d", model_trials));
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("recovery=%d", recovery));
    void'($value$plusargs("frame_len=%d", frame_len));
    void'($value$plusargs("resync=%d", resync));
    if ($value$plusargs("sym_passes=%d", sym_passes)) reg_sym_passes = sym_passes[2:0];
    $display("SYM_PASSES %0d", reg_sym_passes);
    snrs = '{-18.0, -15.0, -10.0, 3.0};
    void'($urandom(1000 + first));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // the recovery from a forced wrong edge, with a short period
    reg_frame_len = 11'd8;
    reg_resync = 4'd1;
    forced_trial(-18.0, 900 + first);

    reg_frame_len = frame_len[10:0];
    reg_resync = resync[3:0];
    foreach (snrs[s]) begin
      for (int t = 0; t < trials12; t++) trial(12, snrs[s], first + t, 1000, recovery != 0);
      for (int t = 0; t < trials2046; t++) trial(2046, snrs[s], first + t, 600, 1'b0);
      // about 4 minutes of simulation each, so at the lowest SNR only
      if (snrs[s] == -18.0) for (int t = 0; t < trials30690; t++) trial(30690, snrs[s], first + t, 800, 1'b0);
      if (first == 0 && model_trials > 0) begin
        sss_model_trials(1, snrs[s], 12, HIST_LOG2, int'(reg_sym_passes), model_trials,
                         recovery != 0 ? int'(reg_resync) * period_symbols() : 0);
        if (trials2046 > 0) begin
          sss_model_trials(1, snrs[s], 2046, HIST_LOG2, int'(reg_sym_passes), model_trials / 10, 0);
          sss_model_trials(1, snrs[s], 30690, HIST_LOG2, int'(reg_sym_passes), model_trials / 100, 0);
        end
      end
    end

    // At the reset pass count wrong locks are rare, so a second batch at SF 12
    // and -18 dB with another count measures the recovery on the design.
    if (recovery_passes >= 0) begin
      reg_sym_passes = recovery_passes[2:0];
      for (int t = 0; t < trials12; t++) trial(12, -18.0, 50000 + first + t, 1000, recovery != 0);
      if (first == 0 && model_trials > 0)
        sss_model_trials(1, -18.0, 12, HIST_LOG2, recovery_passes, model_trials,
                         recovery != 0 ? int'(reg_resync) * period_symbols() : 0);
    end

    if (pulses != pulses_expected) fail($sformatf("%0d recovery pulses, expected %0d", pulses, pulses_expected));
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d differences from the model", errors);
    $finish;
  end

endmodule
